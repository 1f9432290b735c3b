import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
sys.path.insert(0, str(HERE.parent / "perf"))
import assoc_ref as ar  # noqa: E402
import ovf_model as om  # noqa: E402
import scenarios_multi as sm  # noqa: E402
import step_report  # noqa: E402
from scenarios import ScenarioError, sort_dets  # noqa: E402
from scenarios_assoc import FRAME_DT, pair_set, predict_track  # noqa: E402

LIST_DEPTH = 32            # candidate list length (specification, Association)

# LAYOUT
# Every track of a group is born at one range with zero speed, so that all
# of them share one range window and their innovation covariance has no
# range-azimuth term. With a Doppler residual of zero the distance then
# splits into a range part a (the detection's) and an azimuth part b (the
# track's), so that every track ranks the detections alike and every
# detection ranks the tracks alike, and track k takes the detection of
# rank k. Rank order differs from list order, because the range offsets
# alternate in sign.
AZIMUTH = 0.3
TRACK_STEP = 0.05          # b rise from one track to the next
TRACK_FIRST = 0.2          # b of the first track
FILL_AZIMUTH = 0.15        # azimuth offset of a detection that fails every gate
WINDOW_USE = 0.95          # part of the window half-width the offsets may use


def birth_innovation(params, r, azimuth):
    """Innovation covariance at the contending frame of a track born at
    (r, azimuth) with zero speed."""
    x = np.array([r * math.cos(azimuth), 0.0, 0.0, r * math.sin(azimuth), 0.0, 0.0])
    p0p, p0v, p0a = (om.f32(params[w]) for w in (5, 6, 7))
    P = np.diag([p0p, p0v, p0a, p0p, p0v, p0a])
    return predict_track(params, om.Track(0, om.TENTATIVE, 1, 0, 1, x, P))[1]


class Group:
    """Tracks at one range whose azimuth offsets give their b values, and
    detections whose range offsets give their a values."""

    def __init__(self, s, c, r, b_values):
        self.r = r
        self.S = birth_innovation(s.model.params[c], r, AZIMUTH)
        inverse = np.linalg.inv(self.S)
        self.range_weight = float(inverse[0, 0])
        self.half_width = math.sqrt(om.f32(s.model.params[c][4]) * float(self.S[0, 0]))
        self.b_values = list(b_values)
        self.slots = []

    def births(self):
        scale = math.sqrt(float(self.S[1, 1]))
        return [(self.r, AZIMUTH + scale * math.sqrt(b), 0.0) for b in self.b_values]

    def offset(self, a, sign):
        value = sign * math.sqrt(a / self.range_weight)
        if abs(value) > WINDOW_USE * self.half_width:
            raise ScenarioError(f"range offset {value:.3f} leaves the window "
                                f"({self.half_width:.3f})")
        return value

    def det(self, a, sign):
        return (self.r + self.offset(a, sign), AZIMUTH, 0.0)

    def fillers(self, count):
        """Detections inside the window that fail every gate."""
        span = WINDOW_USE * self.half_width
        return [(self.r + v, AZIMUTH - FILL_AZIMUTH, 0.0)
                for v in np.linspace(-span, span, count)]


def ladder(count, first=TRACK_FIRST, step=TRACK_STEP):
    return [first + step * k for k in range(count)]


def levels(count, low, high):
    return [float(v) for v in np.geomspace(low, high, count)]


def alternate(values):
    return [(a, 1.0 if k % 2 == 0 else -1.0) for k, a in enumerate(values)]


# CHECKS
class RescanScene(sm.MultiScene):
    """A scene of contending frames whose step logs must show the rescans
    that the specification gives."""

    def __init__(self, name, seed):
        super().__init__(name, seed, latency=(0, 40), stall=20)
        self.out_dir = None
        self.meta = dict(kind="model", steps=True, contending={})

    def finish(self, out_dir):
        self.out_dir = Path(out_dir)
        return super().finish(out_dir)

    def extra_check(self, result):
        try:
            steps = step_report.parse(self.out_dir / f"{self.name}.steps")
        except (OSError, ValueError) as err:
            return [f"step log: {err}"], []
        problems, lines = [], []
        for c, want in self.meta["contending"].items():
            rows = result["table"].get(c, [])
            row = next((r for r in rows if r["tag"] == want["tag"]), None)
            if row is None or row["push"] is None:
                problems.append(f"client {c}: contending frame has no PUSH or COMPL line")
                continue
            gates = [st for st in steps if st["kind"] == "StepGate" and st["client"] == c
                     and row["push"] <= st["start"] <= row["compl"]]
            # A window scan ends with the GATE step that reports no
            # continuation, so every scan past one a track is a rescan
            scans = sum(1 for st in gates if not st["more"])
            rescans = scans - want["tracks"]
            lines.append(f"client {c}: {len(gates)} GATE steps, {scans} window scans over "
                         f"{want['tracks']} tracks, so {rescans} rescans against "
                         f"{want['rescans']}")
            if rescans != want["rescans"]:
                problems.append(f"client {c}: {rescans} rescans in the step log, the "
                                f"specification gives {want['rescans']}")
            if len(self.meta["contending"]) > 1 and gates:
                first, last = gates[0]["start"], gates[-1]["end"]
                beside = sum(1 for st in steps if st["client"] != c
                             and st["client"] in self.meta["contending"]
                             and first <= st["start"] <= last)
                lines.append(f"client {c}: {beside} steps of the other client between its "
                             f"first and last GATE step")
                if not beside:
                    problems.append(f"client {c}: no step of the other client ran between "
                                    f"its GATE steps")
        return problems, lines


def own_lists(res):
    """Every passing pair of each track in (d2, list index) order."""
    return ar.candidate_lists(pair_set(res, 0))


def rank_of(lists, res, slot):
    """Place of a track's match in its full ordered list, or None."""
    pr = res.matches.get(slot)
    if pr is None:
        return None
    return [det for _, det in lists[slot]].index(pr.index)


def certain_rescans(lists, res):
    """A track that hits at place n of its list has rescanned n // 32
    times, and one that misses has run through every list it had."""
    total = 0
    for slot, entries in lists.items():
        place = rank_of(lists, res, slot)
        if place is None:
            total += max(0, -(-len(entries) // LIST_DEPTH) - 1)
        else:
            total += place // LIST_DEPTH
    return total


def expect(s, cond, text):
    if not cond:
        raise ScenarioError(f"{s.name}: {text}")


def contend(s, c, dets):
    """Push a contending frame and keep what its step log must show."""
    tracks = len(s.model.tracks[c].tracks)
    res = s.frame(c, sort_dets(dets), dt=FRAME_DT)
    held, proposals, rescans = ar.deferred_acceptance(pair_set(res, s.cfg.tracks))
    expect(s, held == {slot: p.index for slot, p in res.matches.items()},
           "the model's matching is not the greedy reference's")
    expect(s, not res.ambiguous, f"close decisions {res.ambiguous[:3]}")
    lists = own_lists(res)
    certain = certain_rescans(lists, res)
    expect(s, certain == rescans, f"{certain} rescans from the lists, {rescans} by the reference")
    s.notes.append(f"client {c}: {len(res.pairs)} passing pairs, {proposals} proposals, "
                   f"{rescans} rescans, {len(res.matches)} hits, {res.births} births")
    s.meta["contending"][c] = dict(tag=res.tag, tracks=tracks, rescans=rescans)
    return res, lists


def birth_frame(s, c, dets):
    res = s.frame(c, sort_dets(dets), dt=FRAME_DT, margins=False)
    expect(s, res.births == len(dets) and not res.dropped, f"{res.births} births")
    s.wait_client(c)
    return sorted(s.model.tracks[c].tracks)


# LADDER OF DISTINCT DISTANCES
# Group A: tracks over four fewer detections. Tracks from 32 on take a
# detection of a rescan, tracks from 64 on one of a second, and the last
# four end without a hit after running through every list. Group B: 32
# tracks over 32 near detections and two tracks behind them. One passes
# with exactly those 32, loses them all and has no rescan. The other passes
# with one far detection besides, which it takes on a rescan of one entry.
LADDER_SHORT = 4           # tracks more than detections
LADDER_LEVELS = (0.25, 11.5)
LADDER_FILL = 8
HEAD_TRACKS = LIST_DEPTH
TAIL_ONE_MORE = 5.0        # b of the tail track that passes 33 detections
TAIL_EXACT = 6.5           # b of the tail track that passes exactly 32
NEAR_LEVELS = (0.25, 7.5)
FAR_ONE = 10.5             # passes the heads and the first tail only
FAR_OTHERS = (11.6, 12.2, 12.8, 13.4)
HEAD_FILL = 6


class Ladder:
    def __init__(self, s, c, tracks, tails):
        self.s, self.c = s, c
        self.tracks = tracks
        self.dets = tracks - LADDER_SHORT
        self.group_a = Group(s, c, 40.0, ladder(tracks))
        self.group_b = None
        if tails:
            self.group_b = Group(s, c, 70.0, ladder(HEAD_TRACKS) + [TAIL_ONE_MORE, TAIL_EXACT])

    def births(self):
        births = self.group_a.births()
        if self.group_b:
            births += self.group_b.births()
        slots = birth_frame(self.s, self.c, births)
        self.group_a.slots = slots[:self.tracks]
        if self.group_b:
            self.group_b.slots = slots[self.tracks:]

    def detections(self):
        group_a, group_b = self.group_a, self.group_b
        dets = [group_a.det(a, sign) for a, sign in alternate(levels(self.dets, *LADDER_LEVELS))]
        dets += group_a.fillers(LADDER_FILL)
        if group_b:
            near = alternate(levels(HEAD_TRACKS, *NEAR_LEVELS))
            far = alternate([FAR_ONE] + list(FAR_OTHERS))
            dets += [group_b.det(a, sign) for a, sign in near + far]
            dets += group_b.fillers(HEAD_FILL)
        return dets

    def check(self, res, lists):
        s = self.s
        for k, slot in enumerate(self.group_a.slots):
            count = len(lists.get(slot, []))
            expect(s, count == self.dets, f"slot {slot} passes {count} detections")
            want = k if k < self.dets else None
            got = rank_of(lists, res, slot)
            expect(s, got == want, f"slot {slot} takes its entry {got}, expected {want}")
        expect(s, rank_of(lists, res, self.group_a.slots[-1 - LADDER_SHORT]) >= LIST_DEPTH,
               "no track of the ladder hits after a rescan")
        if not self.group_b:
            return
        for k, slot in enumerate(self.group_b.slots[:HEAD_TRACKS]):
            got = rank_of(lists, res, slot)
            expect(s, got == k, f"head slot {slot} takes its entry {got}, expected {k}")
        one_more, exact = self.group_b.slots[HEAD_TRACKS:]
        expect(s, len(lists.get(one_more, [])) == LIST_DEPTH + 1
               and rank_of(lists, res, one_more) == LIST_DEPTH,
               f"slot {one_more} does not take the one entry of its rescan")
        expect(s, len(lists.get(exact, [])) == LIST_DEPTH and exact not in res.matches,
               f"slot {exact} does not lose exactly {LIST_DEPTH} passing detections")


# TIES ACROSS THE END OF A LIST
# Identical tracks over triples of identical detections, so that detection
# ties fall to the lower list index and track ties to the lower slot. Each
# multiple of 32 entries cuts through a triple (entries 30 to 32 and 63 to
# 65), so a rescan must resume above the (d2, list index) of the last entry,
# not above its distance alone. A detection that fails every gate sits at
# the same range between the last member of the list and the first of the
# rescan.
TIE_LEVELS = (0.25, 13.0)
TIE_FILL = 6


class Ties:
    def __init__(self, s, c, tracks, triples):
        self.s, self.c = s, c
        self.triples = triples
        self.group = Group(s, c, 55.0, [TRACK_FIRST] * tracks)
        self.cuts = list(range(LIST_DEPTH, tracks, LIST_DEPTH))
        if any(cut % 3 == 0 for cut in self.cuts) or 3 * triples < tracks:
            raise ScenarioError(f"{s.name}: {tracks} tracks over {triples} triples")

    def births(self):
        self.group.slots = birth_frame(self.s, self.c, self.group.births())

    def detections(self):
        inside = {cut // 3: cut % 3 for cut in self.cuts}
        dets = []
        for level, (a, sign) in enumerate(alternate(levels(self.triples, *TIE_LEVELS))):
            z = self.group.det(a, sign)
            members = [z, z, z]
            if level in inside:
                members.insert(inside[level], (z[0], AZIMUTH - FILL_AZIMUTH, 0.0))
            dets += members
        return dets + self.group.fillers(TIE_FILL)

    def check(self, res, lists):
        s = self.s
        for k, slot in enumerate(self.group.slots):
            got = rank_of(lists, res, slot)
            expect(s, got == k, f"slot {slot} takes its entry {got}, expected {k}")
        entries = lists[self.group.slots[0]]
        for cut in self.cuts:
            (d_last, i_last), (d_next, i_next) = entries[cut - 1], entries[cut]
            expect(s, d_last == d_next and i_next > i_last + 1,
                   f"entries {cut - 1} and {cut} do not tie on d2 around a failing detection")


# SCENES
def one_client(name, seed, c, make):
    s = RescanScene(name, seed)
    s.setup_client(c, params=sm.PERF_PARAMS)
    part = make(s, c)
    s.comment("births")
    part.births()
    s.comment("contending frame: later tracks run past their first lists")
    part.check(*contend(s, c, part.detections()))
    s.wait_client(c)
    return s


def two_clients(name="assoc_rescan_two_clients", seed=363):
    """A short ladder and a short tie group on two clients, whose
    contending frames are pushed together so that their GATE and ASSOC
    steps interleave."""
    s = RescanScene(name, seed)
    for c in (0, 1):
        s.setup_client(c, params=sm.PERF_PARAMS)
    parts = {0: Ladder(s, 0, 40, tails=False), 1: Ties(s, 1, 36, 12)}
    for c, part in parts.items():
        s.comment(f"births of client {c}")
        part.births()
    s.comment("contending frames of both clients")
    results = {c: contend(s, c, part.detections()) for c, part in parts.items()}
    for c, part in parts.items():
        part.check(*results[c])
    s.settle()
    return s


SCENES = {
    "assoc_rescan_ladder": lambda: [one_client("assoc_rescan_ladder", 361, 2,
                                               lambda s, c: Ladder(s, c, 72, tails=True))],
    "assoc_rescan_ties": lambda: [one_client("assoc_rescan_ties", 362, 3,
                                             lambda s, c: Ties(s, c, 70, 24))],
    "assoc_rescan_two_clients": lambda: [two_clients()],
}
