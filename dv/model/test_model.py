import math
import sys
import unittest
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import assoc_ref as ar  # noqa: E402
import ovf_model as om  # noqa: E402

WINDOW = om.Partition(0, 7, 0x10000, 0x1FFFF)
DESC = 0x10000
DETS = 0x10400
OUT = 0x11000


def f(x):
    return om.bits32(x)


def make_frame(mem, dets, dt=0.0, c=1.0, s=0.0, tx=0.0, ty=0.0, ex=0.0, ey=0.0,
               cap=8, tag=0x55, budget=0):
    words = [om.DESC_MAGIC, tag, DETS, 0, len(dets), cap, OUT, 0,
             f(dt), f(c), f(s), f(tx), f(ty), f(ex), f(ey), budget]
    for w, v in enumerate(words):
        mem.write32(DESC + 4 * w, v)
    for i, (r, a, v) in enumerate(dets):
        for w, x in enumerate((r, a, v)):
            mem.write32(DETS + 16 * i + 4 * w, f(x))


def params(**kw):
    p = list(om.PARAM_RESET)
    for name, value in kw.items():
        i = om.PARAM_NAMES.index(name)
        p[i] = value if name == "mnk" else f(value)
    return p


def track(x, P=None, ident=7):
    P = np.diag([1.0, 25.0, 4.0, 1.0, 25.0, 4.0]) if P is None else P
    return om.Track(ident, om.TENTATIVE, 1, 0, 1, np.array(x, dtype=float), P)


class Association(unittest.TestCase):
    def test_dr1(self):
        # A (slot 0) gates d1 at 1 and d2 at 2, B (slot 1) only d2 at 3
        pairs = [om.Pair(0, 1, 1.0), om.Pair(0, 2, 2.0), om.Pair(1, 2, 3.0)]
        m = om.greedy(pairs)
        self.assertEqual({s: p.index for s, p in m.items()}, {0: 1, 1: 2})

    def test_tie_slot_then_index(self):
        pairs = [om.Pair(3, 0, 2.0), om.Pair(1, 0, 2.0), om.Pair(1, 4, 2.0)]
        m = om.greedy(pairs)
        self.assertEqual({s: p.index for s, p in m.items()}, {1: 0})
        pairs = [om.Pair(2, 5, 1.0), om.Pair(2, 3, 1.0), om.Pair(4, 3, 1.5)]
        m = om.greedy(pairs)
        self.assertEqual({s: p.index for s, p in m.items()}, {2: 3})

    def test_one_to_one(self):
        rng = np.random.default_rng(3)
        pairs = [om.Pair(int(s), int(d), float(rng.integers(0, 5)))
                 for s in range(6) for d in range(6) if rng.random() < 0.5]
        m = om.greedy(pairs)
        self.assertEqual(len({p.index for p in m.values()}), len(m))


    def test_equals_reference(self):
        # Random and directed pair sets, ties included, against the
        # separately written greedy reference
        for ps in ar.generate(7, 300):
            pairs = [om.Pair(s, d, ar.d2_value(b)) for s, d, b in ps.pairs
                     if s not in ps.flagged]
            got = {s: p.index for s, p in om.greedy(pairs).items()}
            self.assertEqual(got, ar.greedy_reference(ps), ps.kind)


class Counters(unittest.TestCase):
    def run_seq(self, hits, mnk=(2, 3, 3)):
        trk = track([10, 0, 0, 0, 0, 0])
        out = []
        for h in hits:
            deleted = om.advance(trk, h, *mnk)
            out.append((trk.state, trk.history, trk.misses, trk.age, deleted))
            if deleted:
                break
        return out

    def test_confirm_second_frame(self):
        self.assertEqual(self.run_seq([1])[-1], (om.CONFIRMED, 0b11, 0, 2, False))

    def test_confirm_third_frame(self):
        self.assertEqual(self.run_seq([0, 1])[-1], (om.CONFIRMED, 0b101, 0, 3, False))

    def test_tentative_deleted_at_age_n(self):
        self.assertEqual(self.run_seq([0, 0]),
                         [(om.TENTATIVE, 0b10, 1, 2, False),
                          (om.TENTATIVE, 0b100, 2, 3, True)])

    def test_confirmed_deleted_after_k_misses(self):
        out = self.run_seq([1, 1, 0, 0, 0])
        self.assertEqual(out[-1], (om.CONFIRMED, 0b000, 3, 6, True))
        self.assertEqual(len(out), 5)

    def test_hit_clears_misses(self):
        out = self.run_seq([1, 0, 0, 1, 0])
        self.assertEqual(out[-1], (om.CONFIRMED, 0b010, 1, 6, False))

    def test_age_saturates(self):
        out = self.run_seq([1] * 300, mnk=(1, 8, 1))
        self.assertEqual(out[-1][3], 255)
        self.assertEqual(out[-1][1], 0xFF)

    def test_m_of_n_wide(self):
        # 3 of 5: hits in frames 2 and 4 with the birth make three ones
        out = self.run_seq([1, 0, 1], mnk=(3, 5, 2))
        self.assertEqual(out[-1], (om.CONFIRMED, 0b1101, 0, 4, False))


class Arithmetic(unittest.TestCase):
    def test_wrap(self):
        ar = om.Arith(np.float64)
        self.assertAlmostEqual(ar.wrap(3.1 - (-3.1)), 6.2 - 2 * math.pi)
        self.assertAlmostEqual(ar.wrap(-3.1 - 3.1), 2 * math.pi - 6.2)
        self.assertEqual(ar.wrap(-math.pi), -math.pi)
        self.assertEqual(ar.wrap(math.pi), -math.pi)

    def test_cholesky_pivots(self):
        ar = om.Arith(np.float64)
        self.assertIsNone(ar.cholesky(np.zeros((3, 3))))
        self.assertIsNone(ar.cholesky(np.array([[1.0, 1, 0], [1, 1, 0], [0, 0, 1]])))
        self.assertIsNotNone(ar.cholesky(np.eye(3)))


class Frames(unittest.TestCase):
    def setUp(self):
        self.cfg = om.Config()
        self.mem = om.Memory()

    def run1(self, state, dets, prm=None, **kw):
        make_frame(self.mem, dets, **kw)
        return om.run_frame(self.cfg, WINDOW, state, DESC, prm or params(q=0.0),
                            self.mem)

    def test_update_hand_values(self):
        # dt 0 so P' = P and S is diagonal
        st = om.ClientTracks({0: track([10, 0, 0, 0, 0, 0])}, 1)
        res = self.run1(st, [(10.5, 0.02, 1.0)])
        self.assertEqual(res.status, om.STATUS_OK)
        self.assertEqual(len(res.records), 1)
        # register defaults and detection fields as binary32
        vr, va, vd = (om.f32(b) for b in om.PARAM_RESET[:3])
        yr, ya = om.f32(f(10.5)) - 10, om.f32(f(0.02))
        d2 = yr**2 / (1 + vr) + ya**2 / (0.01 + va) + 1.0 / (25 + vd)
        self.assertAlmostEqual(res.matches[0].d2, d2, places=12)
        x = st.tracks[0].x
        self.assertAlmostEqual(x[0], 10 + yr / (1 + vr), places=12)
        self.assertAlmostEqual(x[1], 25 / (25 + vd), places=12)
        self.assertAlmostEqual(x[3], 0.1 * ya / (0.01 + va), places=12)
        P = st.tracks[0].P
        self.assertAlmostEqual(P[0, 0], vr / (1 + vr), places=12)
        self.assertAlmostEqual(P[1, 1], 25 * vd / (25 + vd), places=12)
        self.assertAlmostEqual(P[3, 3], va / (0.01 + va), places=12)
        self.assertAlmostEqual(P[2, 2], 4.0, places=9)
        rec = res.records[0]
        self.assertEqual(rec[0], 7)
        self.assertEqual(rec[1], om.CONFIRMED | (0b11 << 8) | (2 << 24))
        self.assertEqual(rec[2], 0)
        self.assertEqual(rec[3], f(d2))
        self.assertEqual(res.compl_words(), [0x55, om.COMPL_VALID, 1, 0, 0])

    def test_prediction_with_ego_turn(self):
        # Rotation by 90 degrees and a translation, q 0
        st = om.ClientTracks({0: track([20, 1, 0.5, 5, -2, 0], np.eye(6))}, 1)
        self.run1(st, [], dt=0.1, c=0.0, s=1.0, tx=-1.0, ty=0.5)
        x = st.tracks[0].x
        dt = om.f32(f(0.1))
        px, vx = 20 + dt + 0.25 * dt * dt, 1 + 0.5 * dt
        py = 5 - 2 * dt
        self.assertAlmostEqual(x[0], -py - 1.0, places=12)
        self.assertAlmostEqual(x[3], px + 0.5, places=12)
        self.assertAlmostEqual(x[4], vx, places=12)
        self.assertAlmostEqual(x[1], 2.0, places=9)
        self.assertAlmostEqual(x[2], 0.0, places=9)
        self.assertAlmostEqual(x[5], 0.5, places=9)

    def test_birth_values(self):
        st = om.ClientTracks()
        a = math.pi / 6
        res = self.run1(st, [(20.0, a, 3.0)], ex=10.0)
        self.assertEqual(res.births, 1)
        r32, a32 = om.f32(f(20.0)), om.f32(f(a))
        v = 3 + 10 * math.cos(a32)
        want = [r32 * math.cos(a32), v * math.cos(a32), 0, r32 * math.sin(a32),
                v * math.sin(a32), 0]
        np.testing.assert_allclose(st.tracks[0].x, want, rtol=1e-12)
        rec = res.records[0]
        self.assertEqual(rec[:4], [0, om.TENTATIVE | (1 << 8) | (1 << 24), 0, 0])
        self.assertEqual(rec[10], f(1.0))
        self.assertEqual(rec[16], f(25.0))
        self.assertEqual(st.next_id, 1)

    def test_rejections(self):
        st = om.ClientTracks()
        nan = float("nan")
        dets = [(0.5, 0, 0), (5, 0, 0), (6, 3.2, 0), (7, nan, 0), (4, 0, 0),
                (8, 0, float("inf")), (201, 0, 0), (9, -3.1415925, 1)]
        res = self.run1(st, dets)
        self.assertEqual(res.rejected, 6)
        self.assertEqual([r[2] for r in res.records], [1, 7])

    def test_pi32_edge_accepted(self):
        st = om.ClientTracks()
        res = self.run1(st, [(5, om.f32(om.PI32_BITS), 0)])
        self.assertEqual(res.rejected, 0)

    def test_births_fill_lowest_slot_and_drop(self):
        st = om.ClientTracks({1: track([100, 0, 0, 0, 0, 0])}, 5)
        dets = [(10 + i, 0.1 * i, 0) for i in range(9)]
        res = self.run1(st, dets)
        self.assertEqual(sorted(st.tracks), list(range(8)))
        self.assertEqual(res.births, 7)
        self.assertEqual(res.dropped, 2)
        self.assertEqual(st.tracks[0].ident, 5)
        self.assertEqual(st.tracks[2].ident, 6)

    def test_overflow(self):
        st = om.ClientTracks()
        res = self.run1(st, [(10 + i, 0, 0) for i in range(5)], cap=3)
        self.assertEqual(len(res.records), 5)
        self.assertEqual(res.flags, om.FLAG_OUT_OVERFLOW)
        self.assertEqual(res.compl_words()[2], 5)

    def test_not_positive_definite(self):
        zero = params(var_range=0.0, var_azimuth=0.0, var_doppler=0.0, q=0.0)
        st = om.ClientTracks({0: track([10, 0, 0, 0, 0, 0], np.zeros((6, 6))),
                              1: track([12, 0, 0, 0, 0, 0], ident=8)}, 9)
        res = self.run1(st, [(10.0, 0.0, 0.0)], prm=zero)
        self.assertEqual(res.npd, 1)
        self.assertEqual(sorted(st.tracks), [1])
        self.assertEqual(res.records[0][2], 0)

    def test_below_rmin_does_not_steal(self):
        # DR-3: slot 0 predicts below r_min and would be nearer
        prm = params(q=0.0, r_min=2.0)
        st = om.ClientTracks({0: track([1.9, 0, 0, 0, 0, 0]),
                              1: track([2.6, 0, 0, 0, 0, 0], ident=8)}, 9)
        res = self.run1(st, [(2.1, 0.0, 0.0)], prm=prm)
        self.assertEqual(res.below, 1)
        self.assertEqual([(r[0], r[2]) for r in res.records],
                         [(7, om.NO_DETECTION), (8, 0)])
        self.assertEqual(res.records[0][1] & 0xFFFFFF, om.TENTATIVE | (0b10 << 8) | (1 << 16))

    def test_detection_read_error(self):
        st = om.ClientTracks({0: track([10, 0, 0, 0, 0, 0])}, 1)
        self.mem.add_error(DETS + 16, DETS + 16, "rd")
        res = self.run1(st, [(10, 0, 0), (11, 0, 0)])
        self.assertEqual(res.flags, om.FLAG_DET_READ_ERROR)
        self.assertEqual(res.rejected, 2)
        self.assertEqual(res.records[0][2], om.NO_DETECTION)

    def test_check_errors(self):
        st = om.ClientTracks({0: track([10, 0, 0, 0, 0, 0])}, 1)
        res = self.run1(st, [], dt=-1.0)
        self.assertEqual(res.compl_words(), [0x55, om.COMPL_VALID | 2, 0, 0, 0])
        res = self.run1(st, [], prm=params(mnk=0x324))
        self.assertEqual(res.status, om.STATUS_PARAM_ERROR)
        res = self.run1(st, [], prm=params(r_min=300.0))
        self.assertEqual(res.status, om.STATUS_PARAM_ERROR)
        make_frame(self.mem, [])
        res = om.run_frame(self.cfg, WINDOW, st, DESC + 32, params(), self.mem)
        self.assertEqual(res.compl_words(), [0, om.COMPL_VALID | 2, 0, 0, 0])
        self.assertEqual(len(st.tracks), 1)

    def test_budget_clears(self):
        st = om.ClientTracks({0: track([10, 0, 0, 0, 0, 0])}, 4)
        make_frame(self.mem, [], budget=1)
        res = om.run_frame(self.cfg, WINDOW, st, DESC, params(), self.mem,
                           budget_limit=1)
        self.assertEqual(res.status, om.STATUS_BUDGET)
        self.assertEqual((st.tracks, st.next_id), ({}, 0))


class Registers(unittest.TestCase):
    def test_commit_rules(self):
        blk = om.Block()
        stage = om.REG_STAGE_BASE
        for word, v in enumerate((0, 200, 0x1000, 0, 0x1FFF, 0)):
            self.assertFalse(blk.apb_write(stage + 4 * word, v))
        # overlaps client 1's slots 128 to 255
        self.assertTrue(blk.apb_write(om.REG_COMMIT, 0))
        blk.apb_write(stage + 4, 100)
        self.assertFalse(blk.apb_write(om.REG_COMMIT, 0))
        self.assertTrue(blk.apb_write(om.REG_COMMIT, 4))
        self.assertTrue(blk.apb_write(om.REG_COMMIT, 0, pprot=0))
        blk.apb_write(0x1000, 1)
        self.assertTrue(blk.apb_write(om.REG_COMMIT, 0))
        self.assertTrue(blk.apb_write(om.REG_QUANTUM, 0))
        self.assertTrue(blk.apb_write(om.REG_ID, 0))
        self.assertTrue(blk.apb_write(0x1000 + om.REG_STATUS, 0))

    def test_refused_push(self):
        blk = om.Block()
        self.assertTrue(blk.apb_write(0x1000 + om.REG_DESC_HI, 0))
        self.assertEqual(blk.refused[0], 1)


if __name__ == "__main__":
    unittest.main()
