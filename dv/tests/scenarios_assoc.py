import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import assoc_ref as ar  # noqa: E402
import ovf_model as om  # noqa: E402
import scenarios_multi as sm  # noqa: E402
from scenarios import ScenarioError, sort_dets  # noqa: E402
from scenarios_multi import Flooder  # noqa: E402
from scenarios_review import ReviewScene  # noqa: E402

# FRAME-TIME SETUP
# One client owns all 512 slots, so that the births of the measured frame
# fill the slots its 256 tracks leave free.
SOLO = om.Config(clients=1)
FRAME_DT = 0.05
FRAME_TRACKS = sm.PERF_TRACKS
FRAME_DETS = sm.PERF_DETS
WINDOW_DETS = sm.PERF_WINDOW_DETS
FILL_RANGE = (70.0, 195.0)     # no track's window reaches this far
DELETE_MNK = 0x333             # M = N = 3: a track born, coasting, then hit is deleted
MEASURED_WAIT = 5_000_000      # cycles; far past the limit, to measure a slow frame


def frame_time_scene(name, seed, mnk=None):
    s = ReviewScene(name, seed, latency=(20, 60), stall=20, cfg=SOLO)
    s.meta = dict(kind="perf", client=0, limit=sm.PERF_LIMIT)
    params = dict(sm.PERF_PARAMS)
    if mnk is not None:
        params["mnk"] = mnk
    s.setup_client(0, first=0, last=SOLO.tracks - 1, params=params)
    return s


def birth_frame(s, births, what):
    s.comment(f"births of {what}")
    s.frame(0, sort_dets(births), dt=FRAME_DT, margins=False)
    s.wait_client(0)
    if len(s.model.tracks[0].tracks) != len(births):
        raise ScenarioError(f"{s.name}: births did not fill {len(births)} slots")


def fill(rng, count):
    return [(rng.uniform(*FILL_RANGE), rng.uniform(-1.3, 1.3), rng.uniform(-5, 5))
            for _ in range(count)]


def pair_set(res, tracks):
    ps = ar.PairSet(tracks, max((p.index for p in res.pairs), default=-1) + 1)
    ps.pairs = [(p.slot, p.index, ar.d2_bits(p.d2)) for p in res.pairs]
    return ps


def measured_frame(s, dets, margins=True, hits=None, births=None):
    """Push the measured frame between two counter logs and keep the
    figures that the runner prints."""
    dets = sort_dets(dets)
    if len(dets) != FRAME_DETS:
        raise ScenarioError(f"{s.name}: {len(dets)} detections")
    crowd = sm.window_load(s, 0, dets, dt=FRAME_DT)
    if crowd > WINDOW_DETS:
        raise ScenarioError(f"{s.name}: {crowd} detections in one window")
    tracks = len(s.model.tracks[0].tracks)
    s.comment(f"measured frame, {tracks} tracks, at most {crowd} detections in a window")
    s.cmds.append("log_counters")
    res = s.frame(0, dets, dt=FRAME_DT, margins=margins)
    s.budget_cycles[0] = max(s.budget_cycles[0], MEASURED_WAIT)
    s.wait_client(0)
    s.cmds.append("log_counters")
    held, proposals, rescans = ar.deferred_acceptance(pair_set(res, SOLO.tracks))
    if held != {slot: p.index for slot, p in res.matches.items()}:
        raise ScenarioError(f"{s.name}: the model's matching is not the greedy reference's")
    if hits is not None and len(res.matches) != hits:
        raise ScenarioError(f"{s.name}: {len(res.matches)} tracks hit, expected {hits}")
    if births is not None and res.births != births:
        raise ScenarioError(f"{s.name}: {res.births} births, expected {births}")
    s.meta.update(measured_tag=res.tag, max_window_dets=crowd, tracks=tracks,
                  pairs=len(res.pairs), proposals=proposals, rescans=rescans,
                  hits=len(res.matches), births=res.births, dropped=res.dropped)
    return res


# PREDICTIONS
def predict_track(params, trk, dt=FRAME_DT):
    """Predicted measurement, innovation covariance and its factor of a
    track, in float64."""
    calc = om.Arith(np.float64)
    A, Q = calc.transition(dt, 1.0, 0.0, om.f32(params[3]))
    xp = A @ trk.x
    Pp = om.symmetric_from_upper(A @ trk.P @ A.T + Q)
    _, h, H = calc.measure(xp, 0.0, 0.0)
    R = np.diag([om.f32(params[0]), om.f32(params[1]), om.f32(params[2])])
    S = H @ Pp @ H.T + R
    return h, S, calc.cholesky(S)


def prediction(s, slot, dt=FRAME_DT, c=0):
    return predict_track(s.model.params[c], s.model.tracks[c].tracks[slot], dt)


def det_at(h, S, d2, direction):
    """A detection at distance d2 from the prediction h along direction,
    given in units of the square roots of the diagonal of S."""
    u = np.array(direction) * np.sqrt(np.diag(S))
    norm = float(u @ np.linalg.solve(S, u))
    y = math.sqrt(d2 / norm) * u
    return tuple(float(v) for v in h + y)


def contending_dets(h, S, count, low=0.05, high=15.0):
    """count detections on one line through h at geometrically spaced
    distances, so that no two are near a tie."""
    dets = []
    for k, value in enumerate(np.geomspace(low, high, count)):
        sign = 1.0 if k % 2 == 0 else -1.0
        dets.append(det_at(h, S, value, (sign, 0.5 * sign, 0.3 * sign)))
    return dets


# SPREAD AND CLUSTERED RANGES
def spread(name, clustered):
    s = frame_time_scene(name, 330 + clustered)
    rng = np.random.default_rng(331)
    if clustered:
        bands = FRAME_TRACKS // 8
        ranges = [12.0 + 5.5 * (k // 8) for k in range(FRAME_TRACKS)]
        azimuths = [-1.2 + 0.34 * (k % 8) for k in range(FRAME_TRACKS)]
    else:
        ranges = list(np.linspace(10.0, 190.0, FRAME_TRACKS))
        azimuths = list(rng.uniform(-1.2, 1.2, FRAME_TRACKS))
    truth = sort_dets([(r, a, 0.0) for r, a in zip(ranges, azimuths)])
    birth_frame(s, truth, "every track")

    dets = [(r + rng.normal(0, 0.05), a + rng.normal(0, 0.003), rng.normal(0, 0.05))
            for r, a, _ in truth]
    for k in range(FRAME_DETS - len(dets)):
        if clustered:
            band = k % bands
            dets.append((12.0 + 5.5 * band + rng.uniform(-0.2, 0.2), rng.uniform(-1.3, 1.3),
                         rng.uniform(-5, 5)))
        else:
            dets.append((rng.uniform(6.0, 194.0), rng.uniform(-1.3, 1.3), rng.uniform(-5, 5)))
    measured_frame(s, dets, margins=False)
    return s


# CONTENDING GROUPS
def contend(name, groups, per_group, seed):
    """groups of per_group identical tracks. Every track of a group sees
    the same 32 detections and ranks them alike, so track i of a group
    takes the i-th nearest after i refusals."""
    s = frame_time_scene(name, seed)
    spacing = 170.0 / groups
    centres = [(12.0 + spacing * g, -0.9 + 1.8 * g / max(groups - 1, 1)) for g in range(groups)]
    birth_frame(s, [(r, a, 0.0) for r, a in centres for _ in range(per_group)],
                f"{groups} groups of {per_group} identical tracks")

    dets = []
    for g in range(groups):
        h, S, _ = prediction(s, g * per_group)
        dets += contending_dets(h, S, WINDOW_DETS)
    rng = np.random.default_rng(seed)
    gaps = [(r + 4.0, r + spacing - 4.0) for r, _ in centres]
    for k in range(FRAME_DETS - len(dets)):
        lo, hi = gaps[k % len(gaps)]
        dets.append((rng.uniform(lo, hi), rng.uniform(-1.3, 1.3), rng.uniform(-5, 5)))
    measured_frame(s, dets, hits=min(groups * per_group, groups * WINDOW_DETS))
    return s


def shared_window(name="shared_window", seed=347):
    """All 256 tracks identical over one window of 32 detections: 32 hit,
    the others miss after proposing to every entry of their lists."""
    s = frame_time_scene(name, seed)
    birth_frame(s, [(40.0, 0.3, 0.0)] * FRAME_TRACKS, "256 identical tracks")
    h, S, _ = prediction(s, 0)
    rng = np.random.default_rng(seed)
    dets = contending_dets(h, S, WINDOW_DETS) + fill(rng, FRAME_DETS - WINDOW_DETS)
    measured_frame(s, dets, hits=WINDOW_DETS)
    return s


# EVERY TRACK HIT AFTER MANY PROPOSALS
# Groups of 16 identical tracks lie along one ray, one window half-width
# apart, and block m of 16 identical detections lies halfway between group m
# and group m + 1, so every window holds two blocks. The Doppler residuals
# make each group prefer the block below its own, which the group below
# holds at a smaller distance, so every track is refused 16 times first.
CHAIN_SIZE = 16
CHAIN_GROUPS = FRAME_TRACKS // CHAIN_SIZE
CHAIN_AZIMUTH = 0.2
CHAIN_RANGE = 20.0
CHAIN_OWN = 5.0            # own distance of group 0
CHAIN_STEP = 0.6           # own distance rise per group
CHAIN_DOPPLER = -18.0      # Doppler of group 0


def chain_factor(params, coasts):
    """Innovation factor of a chain track at the measured frame. Along one
    ray it depends neither on range nor on radial speed."""
    calc = om.Arith(np.float64)
    p0p, p0v, p0a = (om.f32(params[w]) for w in (5, 6, 7))
    x = np.array([30.0 * math.cos(CHAIN_AZIMUTH), 0.0, 0.0, 30.0 * math.sin(CHAIN_AZIMUTH),
                  0.0, 0.0])
    P = np.diag([p0p, p0v, p0a, p0p, p0v, p0a])
    A, Q = calc.transition(FRAME_DT, 1.0, 0.0, om.f32(params[3]))
    for _ in range(coasts):
        x = A @ x
        P = om.symmetric_from_upper(A @ P @ A.T + Q)
    return predict_track(params, om.Track(0, om.TENTATIVE, 1, 0, 1, x, P))[2]


def chain_plan(L):
    """Range step and the Doppler of every group."""
    step = 4.0 * float(L[0, 0])          # w = sqrt(GAMMA) * L11 with GAMMA 16
    offset = 0.5 * step / float(L[0, 0])
    floor = offset * offset
    lean = float(L[2, 0]) * offset
    group_doppler, block_doppler = [], []
    for m in range(CHAIN_GROUPS):
        own = CHAIN_OWN + CHAIN_STEP * m
        if m == 0:
            nu = CHAIN_DOPPLER
        else:
            below = own - 0.5 * CHAIN_STEP
            nu = block_doppler[-1] + lean + float(L[2, 2]) * math.sqrt(below - floor)
        group_doppler.append(nu)
        block_doppler.append(nu + lean + float(L[2, 2]) * math.sqrt(own - floor))
    return step, group_doppler


def chain(name, seed, delete=False):
    s = frame_time_scene(name, seed, mnk=DELETE_MNK if delete else None)
    coasts = 1 if delete else 0
    step, doppler = chain_plan(chain_factor(s.model.params[0], coasts))
    travel = FRAME_DT * (coasts + 1)
    births = []
    for m, nu in enumerate(doppler):
        births += [(CHAIN_RANGE + step * m - nu * travel, CHAIN_AZIMUTH, nu)] * CHAIN_SIZE
    birth_frame(s, births, f"{CHAIN_GROUPS} groups of {CHAIN_SIZE} tracks along one ray")
    if delete:
        s.comment("a frame without detections: every track coasts")
        s.frame(0, [], dt=FRAME_DT, margins=False)
        s.wait_client(0)

    # Each block is placed from its own group's prediction
    dets = []
    for m in range(CHAIN_GROUPS):
        h, S, L = prediction(s, m * CHAIN_SIZE)
        offset = 0.5 * step / float(L[0, 0])
        own = CHAIN_OWN + CHAIN_STEP * m
        doppler_residual = float(L[2, 0]) * offset + float(L[2, 2]) * math.sqrt(own - offset ** 2)
        z = (float(h[0]) + 0.5 * step, CHAIN_AZIMUTH, float(h[2]) + doppler_residual)
        dets += [z] * CHAIN_SIZE
    rng = np.random.default_rng(seed)
    dets += fill(rng, FRAME_DETS - len(dets))
    free = SOLO.tracks - (0 if delete else FRAME_TRACKS)
    measured_frame(s, dets, hits=FRAME_TRACKS,
                   births=min(free, FRAME_DETS - FRAME_TRACKS))
    if delete and s.model.tracks[0].tracks and len(s.model.tracks[0].tracks) != free:
        raise ScenarioError(f"{name}: hit tracks were not deleted")
    return s


# ASSOC CHARGE ALONE AND BESIDE FLOODERS
ASSOC_GROUPS = 4
ASSOC_GROUP_TRACKS = 32


def assoc_charge(name, crowd, seed=351):
    """Client 0 holds four groups of 32 identical tracks over 32 detections
    each. The charge and output of the contending frames must not depend
    on the flooders."""
    s = sm.MultiScene(name, seed, latency=(0, 40), stall=20)
    s.meta = dict(kind="isolation", victim=0, pair=name.rsplit("_", 1)[0],
                  role="crowd" if crowd else "alone")
    s.setup_client(0, params=sm.PERF_PARAMS)
    flooders = []
    if crowd:
        flooders = [Flooder(s, f, 700 + f) for f in range(1, s.cfg.clients)]
        for fl in flooders:
            fl.good()
    centres = [(30.0 + 35.0 * g, -0.6 + 0.4 * g) for g in range(ASSOC_GROUPS)]
    s.frame(0, sort_dets([(r, a, 0.0) for r, a in centres for _ in range(ASSOC_GROUP_TRACKS)]),
            dt=FRAME_DT, margins=False)
    for fl in flooders:
        fl.step()
    s.wait_client(0)
    for k in range(2):
        dets = []
        for g in range(ASSOC_GROUPS):
            h, S, _ = prediction(s, g * ASSOC_GROUP_TRACKS)
            dets += contending_dets(h, S, ASSOC_GROUP_TRACKS, low=0.05 + 0.1 * k)
        s.comment(f"contending frame {k}")
        s.frame(0, sort_dets(dets), dt=FRAME_DT)
        for fl in flooders:
            fl.step()
            fl.step()
        s.wait_client(0)
    for fl in flooders:
        fl.good()
    return s


# DA-2: A HELD DETECTION INDEX CONTESTED IN THE NEXT FRAME
HOLDER, RIVAL = 40, 41


def held_then_contested(name="da2_held_then_contested", seed=352):
    """Frame A: detection 12 goes to slot 40 at d2 0.5. Frame B: only slot
    41 passes with detection 12, at 2.0, and must take it. Frame C gives
    it back to slot 40 at 3.0."""
    s = sm.MultiScene(name, seed, latency=(0, 40), stall=20)
    c = 0
    s.setup_client(c)
    births = [(8.0 + 0.5 * k, 0.5, 0.0) for k in range(HOLDER)]
    births += [(40.0, -0.2, 0.0), (40.0, 0.2, 0.0)]
    s.frame(c, births, margins=False)
    s.wait_client(c)
    if sorted(s.model.tracks[c].tracks) != list(range(RIVAL + 1)):
        raise ScenarioError(f"{name}: births did not fill slots 0 to {RIVAL}")

    # Twelve detections ahead of the contested one and twenty behind it,
    # born in frame A and hit later. They move a little every frame, so
    # that no residual is exactly zero.
    for k, (slot, d2) in enumerate(((HOLDER, 0.5), (RIVAL, 2.0), (HOLDER, 3.0))):
        ahead = [(6.0 + 2.5 * j + 0.05 * k, -1.0, 0.0) for j in range(12)]
        behind = [(50.0 + 3.0 * j + 0.05 * k, 1.0, 0.0) for j in range(20)]
        h, S, _ = prediction(s, slot, dt=0.1)
        z = det_at(h, S, d2, (1.0, 0.4, 0.2))
        s.comment(f"frame {'ABC'[k]}: detection 12 near slot {slot} at d2 {d2}")
        res = s.frame(c, ahead + [z] + behind, dt=0.1)
        other = RIVAL if slot == HOLDER else HOLDER
        got = res.matches.get(slot)
        if got is None or got.index != 12 or other in res.matches:
            raise ScenarioError(f"{name}: frame {k}: slot {slot} does not take detection 12 "
                                f"alone")
        s.wait_client(c)
    return s


# WINDOWS OF MORE THAN 32 CANDIDATES WITH TIES
WIDE_GROUP = 40


def wide_ties(name="wide_window_ties", seed=353):
    """Forty identical tracks over 48 detections in 24 identical pairs, and
    one track over 36 detections in 18 pairs. Tracks tie on every
    detection, and every track ties on two detections, so the result rests
    on the slot and index order alone, and the last eight tracks of the
    group run past 32 entries."""
    s = sm.MultiScene(name, seed, latency=(0, 40), stall=20)
    c = 1
    s.setup_client(c, params=sm.PERF_PARAMS)
    first = s.model.active[c].first
    births = [(50.0, 0.1, 0.0)] * WIDE_GROUP + [(100.0, -0.3, 0.0)]
    s.frame(c, births, dt=FRAME_DT, margins=False)
    s.wait_client(c)
    lone = first + WIDE_GROUP
    if sorted(s.model.tracks[c].tracks) != list(range(first, lone + 1)):
        raise ScenarioError(f"{name}: births did not fill the first {WIDE_GROUP + 1} slots")

    for k in range(2):
        dets = []
        for slot, count in ((first, 24), (lone, 18)):
            h, S, _ = prediction(s, slot, c=c)
            for z in contending_dets(h, S, count, low=0.05 + 0.05 * k):
                dets += [z, z]
        s.comment(f"frame {k}: windows of 48 and 36 candidates in equal pairs")
        res = s.frame(c, sort_dets(dets), dt=FRAME_DT)
        pairs = pair_set(res, s.cfg.tracks)
        held, proposals, rescans = ar.deferred_acceptance(pairs)
        if held != {slot: p.index for slot, p in res.matches.items()}:
            raise ScenarioError(f"{name}: the model's matching is not the greedy reference's")
        if k == 0 and (rescans == 0 or len(res.matches) != WIDE_GROUP + 1):
            raise ScenarioError(f"{name}: {rescans} rescans, {len(res.matches)} matches")
        s.notes.append(f"frame {k}: {len(res.pairs)} passing pairs, {proposals} proposals, "
                       f"{rescans} rescans")
        s.wait_client(c)
    return s


# FOUR CLIENTS CONTENDING AT ONCE
# Every client holds 32 identical tracks over a block of 32 identical
# detections. Track i takes detection i after i refusals, so every list is
# full, the tracks stay identical from frame to frame, and the ASSOC steps
# of the clients interleave. One client starts its frame late and is
# soft-reset while the others run their ASSOC steps, so that its tracks are
# cleared beside their matching. Each client's results must equal those of
# the same frames run alone, where the reset falls early in the frame.
FOUR_TRACKS = 32
FOUR_RESET = 2
FOUR_LATE = 18_000        # cycles between the others' pushes and the late one
FOUR_RESET_WAIT = dict(alone=2_000, crowd=19_300)


def four_births(s, c):
    births = [(40.0 + 30.0 * c, -0.6 + 0.4 * c, 0.0)] * FOUR_TRACKS
    res = s.frame(c, births, dt=FRAME_DT, margins=False)
    if res.births != FOUR_TRACKS:
        raise ScenarioError(f"{s.name}: client {c} gave {res.births} births")


def four_contend(s, c, k):
    slot = min(s.model.tracks[c].tracks)
    h, S, _ = prediction(s, slot, c=c)
    z = det_at(h, S, 1.0 + 0.3 * c + 0.5 * k, (1.0, 0.4, 0.2))
    res = s.frame(c, [z] * FOUR_TRACKS, dt=FRAME_DT)
    lists = {}
    for p in res.pairs:
        lists[p.slot] = lists.get(p.slot, 0) + 1
    filled = sum(1 for n in lists.values() if n == FOUR_TRACKS)
    held, proposals, _ = ar.deferred_acceptance(pair_set(res, s.cfg.tracks))
    if held != {slot: p.index for slot, p in res.matches.items()}:
        raise ScenarioError(f"{s.name}: the model's matching is not the greedy reference's")
    if filled != FOUR_TRACKS or len(res.matches) != FOUR_TRACKS:
        raise ScenarioError(f"{s.name}: client {c} frame {k}: {filled} full lists and "
                            f"{len(res.matches)} hits")
    s.notes.append(f"client {c} frame {k}: {filled} full lists, {proposals} proposals")


def assoc_four(name, clients, role):
    s = sm.MultiScene(name, 354, latency=(0, 40), stall=20)
    s.meta = dict(kind="crowd", role=role, clients=list(clients), reset=FOUR_RESET,
                  pair="assoc_four")
    for c in clients:
        s.setup_client(c, params=sm.PERF_PARAMS)
    for c in clients:
        four_births(s, c)
    s.settle()

    s.comment(f"client {FOUR_RESET} starts late and is soft-reset in mid-frame")
    for c in clients:
        if c != FOUR_RESET:
            four_contend(s, c, 0)
    if FOUR_RESET in clients:
        if role == "crowd":
            s.cmds.append(f"wait {FOUR_LATE}")
        four_contend(s, FOUR_RESET, 0)
        s.cmds.append(f"wait {FOUR_RESET_WAIT[role]}")
        s.soft_reset(FOUR_RESET, fate=sm.ABORT)
    s.settle()

    s.comment(f"client {FOUR_RESET} starts again beside further frames of the others")
    for c in clients:
        if c == FOUR_RESET:
            four_births(s, c)
            s.wait_client(c)
            four_contend(s, c, 0)
        else:
            four_contend(s, c, 1)
    s.settle()
    return s


def assoc_four_set():
    clients = range(om.Config().clients)
    return ([assoc_four(f"assoc_four_alone{c}", [c], "alone") for c in clients]
            + [assoc_four("assoc_four_crowd", list(clients), "crowd")])


# REGISTRY
GROUPS = {
    "perf": {
        "perf_spread": lambda: [spread("perf_spread", False)],
        "perf_clustered": lambda: [spread("perf_clustered", True)],
        "contend_32x8": lambda: [contend("contend_32x8", 32, 8, 345)],
        "contend_8x32": lambda: [contend("contend_8x32", 8, 32, 346)],
        "shared_window": lambda: [shared_window()],
        "chain_hits": lambda: [chain("chain_hits", 348)],
        "chain_births": lambda: [chain("chain_births", 349, delete=True)],
    },
    "assoc": {
        "assoc_charge": lambda: [assoc_charge("assoc_charge_alone", False),
                                 assoc_charge("assoc_charge_crowd", True)],
        "da2_held_then_contested": lambda: [held_then_contested()],
        "wide_window_ties": lambda: [wide_ties()],
        "assoc_four": assoc_four_set,
    },
}
