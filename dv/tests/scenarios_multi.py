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
from scenarios import CTRL_ENABLE, ScenarioError, World, client_reg, sort_dets, window  # noqa: E402

CTRL_SOFT_RESET = 2
STATUS_QUEUED_LSB = 4
STATUS_HELD_LSB = 8
STEP_MAX = 300            # longest step in cycles, from the bounds section

# Fates of a pushed frame
RUN = "run"               # completes as the model says
MAYBE = "maybe"           # completes as the model says or is ABORTED, in push order
ABORT = "abort"           # must be ABORTED
LOST = "lost"             # abandoned by rst, no completion

WIDE_PARAMS = dict(gamma=200.0, var_range=1.0)


# MODEL WITH BUDGETS
class MultiBlock(om.Block):
    """The model, with frames that the generator has proven to pass their
    budget. Such a frame is given a budget below the number of its client's
    tracks, and every track costs at least one step of at least one cycle."""

    def push(self, c, addr):
        refused = super().push(c, addr)
        if not refused:
            self.history[c][-1].update(fate=RUN, group=None, budget_limit=self.budget_limit)
        return refused

    def hard_reset(self):
        history = self.history
        om.Block.__init__(self, self.cfg, self.mem, self.dtype)
        self.history = history
        for events in history:
            events.append(dict(kind="clear", reason="rst"))


# SCENE
class MultiScene(sc.Scene):
    def __init__(self, name, seed, latency=(0, 40), stall=20, cfg=None):
        super().__init__(name, seed, latency, stall, cfg)
        self.model = MultiBlock(self.cfg, self.mem)
        self.shadow = MultiBlock(self.cfg, self.mem, np.float32)
        self.model.enable = self.shadow.enable = 1
        self.plain = False
        self.groups = 0
        self.settled = [0] * self.cfg.clients
        self.meta = dict(kind="model")

    def frame_events(self, c):
        return [ev for ev in self.model.history[c] if ev["kind"] == "frame"]

    def _shadow_events(self, c):
        return [ev for ev in self.shadow.history[c] if ev["kind"] == "frame"]

    # PUSHES
    def push(self, c, desc_addr):
        if not self.plain:
            return super().push(c, desc_addr)
        err = self.model.push(c, desc_addr)
        if self.shadow.push(c, desc_addr) != err:
            raise ScenarioError("model and shadow disagree on a push")
        self.cmds.append(f"push {c} 0x{desc_addr:x} {int(err)}")
        return err

    def refused_push(self, c, desc_addr, why):
        """A push that the block must refuse for a reason the model does not
        follow (queue full, reservation, soft reset running)."""
        self.model.refused[c] += 1
        self.shadow.refused[c] += 1
        self.cmds.append(f"push {c} 0x{desc_addr:x} 1  # {why}")

    def budget_frame(self, c, dets, budget, **kw):
        tracks = len(self.model.tracks[c].tracks)
        if not 0 < budget < tracks:
            raise ScenarioError(f"{self.name}: budget {budget} is not proven short "
                                f"with {tracks} tracks")
        return self.budget_end(c, dets, budget, **kw)

    def budget_end(self, c, dets, budget, **kw):
        """A frame that the charge of its first steps ends by BUDGET. The
        model counts no cycles, so it is told that the frame ends; the run
        checks COMPL5 against the budget."""
        self.model.budget_limit = self.shadow.budget_limit = budget
        try:
            res = self.frame(c, dets, budget=budget, margins=False, **kw)
        finally:
            self.model.budget_limit = self.shadow.budget_limit = 1
        if res.status != om.STATUS_BUDGET:
            raise ScenarioError(f"{self.name}: budget frame gave status {res.status}")
        return res

    def write_refused(self, addr, data, why, pprot=1):
        """A register write the block must refuse although the model would
        take it (a commit of a client with work)."""
        self.cmds.append(f"apb_write 0x{addr:04x} 0x{data & 0xFFFFFFFF:08x} 1"
                         f"{f' {pprot}' if pprot != 1 else ''}  # {why}")

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.cmds.append(f"apb_read 0x{addr:04x} 0x{value:08x} 0x{mask:08x}")

    def status_check(self, c, busy=None, soft=None, queued=None, held=None):
        value = mask = 0
        for bit_value, lsb, width in ((busy, 0, 1), (soft, 1, 1), (queued, STATUS_QUEUED_LSB, 3),
                                      (held, STATUS_HELD_LSB, 3)):
            if bit_value is not None:
                value |= bit_value << lsb
                mask |= ((1 << width) - 1) << lsb
        self.read(client_reg(c, om.REG_STATUS), value, mask)

    # WAITS
    def expected_completions(self, c):
        return sum(1 for ev in self.frame_events(c) if ev["fate"] != LOST)

    def wait_client(self, c):
        total = self.expected_completions(c)
        if total > self.waited[c]:
            timeout = max(sc.WAIT_FLOOR, self.budget_cycles[c])
            self.cmds.append(f"wait_compl {c} {total} {timeout}")
            self.waited[c] = total
            self.budget_cycles[c] = 0
        self.settled[c] = len(self.frame_events(c))

    def settle(self):
        for c in range(self.cfg.clients):
            self.wait_client(c)

    # RESETS
    def _mark_pending(self, c, fate):
        group = self.groups
        self.groups += 1
        for events in (self.frame_events(c), self._shadow_events(c)):
            for ev in events[self.settled[c]:]:
                ev["fate"] = fate
                ev["group"] = group
        self.settled[c] = len(self.frame_events(c))
        return group

    def soft_reset(self, c, fate=MAYBE):
        """Soft reset of a client. Frames not yet waited for complete or are
        ABORTED (MAYBE), or must all be ABORTED (ABORT)."""
        self._mark_pending(c, fate)
        self.model.soft_reset(c)
        self.shadow.soft_reset(c)
        self.cmds.append(f"soft_reset {c}")

    def hard_reset(self, cycles=4):
        for c in range(self.cfg.clients):
            self._mark_pending(c, LOST)
        self.model.hard_reset()
        self.shadow.hard_reset()
        self.cmds.append(f"rst {cycles}")

    def enable(self, value):
        self.write(om.REG_ENABLE, value)

    # OUTPUT
    def finish(self, out_dir):
        path = super().finish(out_dir)
        # REFUSED is exact only where every push of a client has a known answer
        for c in self.meta.get("refused_exact", []):
            self.cmds.insert(-1, f"apb_read 0x{client_reg(c, om.REG_REFUSED):04x} "
                                 f"{self.model.refused[c]}")
        self.cmds.insert(-1, "log_counters")
        with open(path, "w") as fh:
            mem_path = (Path(out_dir) / f"{self.name}.mem").resolve()
            for line in self.cmds:
                fh.write(line.replace("@MEM@", str(mem_path)) + "\n")
        return path

    def expectation(self, mem_path):
        exp = super().expectation(mem_path)
        for c_text, events in exp["clients"].items():
            frames = self.frame_events(int(c_text))
            k = 0
            for ev in events:
                if ev["kind"] != "frame":
                    continue
                src = frames[k]
                k += 1
                ev["fate"] = src["fate"]
                ev["group"] = src["group"]
                ev["budget_limit"] = src["budget_limit"]
                ev["tag"] = src["result"].tag
                ev["budget"] = self.mem.read32(src["addr"] + 4 * 15) if src["addr"] % 4 == 0 else 0
        exp["meta"] = self.meta
        return exp

    def shadow_log(self, path):
        """A log as a correct block would write it, from the float32 shadow."""
        lines = []
        cycle = 1000
        for c in range(self.cfg.clients):
            for ev in self._shadow_events(c):
                res = ev["result"]
                cycle += 5000
                lines.append(f"PUSH {c} {cycle - 4000} 0")
                if ev["fate"] == LOST:
                    continue
                if ev["fate"] == ABORT:
                    words = [0, om.COMPL_VALID | om.STATUS_ABORTED, 0, 0, 0, 7]
                else:
                    words = res.compl_words() + [1 if res.ran_steps else 0]
                    if res.status == om.STATUS_BUDGET:
                        words[5] = ev["budget_limit"] + 1
                lines.append(f"COMPL {c} {cycle} " + " ".join(f"0x{w:08x}" for w in words))
                if ev["fate"] == ABORT or res.status != om.STATUS_OK:
                    continue
                lines += sc.record_lines(res)
        lines.append("PASS")
        Path(path).write_text("\n".join(lines) + "\n")


# STIMULUS HELPERS
def random_dets(rng, count, r_lim=(10.0, 190.0), az_lim=1.2, v_lim=10.0):
    dets = [(rng.uniform(*r_lim), rng.uniform(-az_lim, az_lim), rng.uniform(-v_lim, v_lim))
            for _ in range(count)]
    return sort_dets(dets)


def busy_world(n_targets, seed):
    rng = np.random.default_rng(seed)
    w = World(ego_speed=6.0, ego_yaw_rate=0.05)
    for j in range(n_targets):
        w.add_target(rng.uniform(15, 150), rng.uniform(-1.0, 1.0), speed=rng.uniform(0, 12),
                     course=rng.uniform(-math.pi, math.pi))
    return w


class Flooder:
    """A client that loads the engine and the bus and injects faults."""

    FAULTS = ("magic", "count", "desc_outside", "desc_misaligned", "det_misaligned",
              "out_outside", "dt_nan", "bad_dets", "desc_slverr", "desc_decerr",
              "det_slverr", "det_decerr", "out_slverr", "out_decerr", "param", "soft_reset")

    def __init__(self, scene, c, seed, wide=False, targets=10, clutter=16):
        self.s = scene
        self.c = c
        self.world = busy_world(targets, seed)
        self.clutter = clutter
        self.k = 0
        self.scan = dict(clutter=clutter, pd=0.9)
        scene.setup_client(c, params=dict(WIDE_PARAMS) if wide else None)

    def good(self, margins=True):
        ego = self.world.step(0.1)
        try:
            return self.s.frame(self.c, lambda rng: self.world.scan(rng, **self.scan), ego=ego,
                                retries=40 if margins else 1, margins=margins)
        except ScenarioError:
            self.s.notes.append(f"client {self.c}: a frame without a clear margin")
            return self.s.frame(self.c, lambda rng: self.world.scan(rng, **self.scan), ego=ego,
                                margins=False)

    def fault(self, kind):
        s, c = self.s, self.c
        ego = self.world.step(0.1)
        dets = lambda rng: self.world.scan(rng, **self.scan)  # noqa: E731
        other = window((c + 1) % s.cfg.clients)[0] + 0x40000
        s.comment(f"client {c} fault {kind}")
        if kind == "magic":
            return s.frame(c, dets, ego=ego, desc_words={0: 0xDEADBEEF}, margins=False)
        if kind == "count":
            return s.frame(c, dets, ego=ego, det_count=s.cfg.detections + 1, margins=False)
        if kind == "desc_outside":
            s.push(c, other)
            return s.model.frame_results(c)[-1]
        if kind == "desc_misaligned":
            return s.frame(c, dets, ego=ego, desc_offset=32, margins=False)
        if kind == "det_misaligned":
            # the list follows the descriptor in the window
            det = -(-s.next_addr[c] // om.DESC_BYTES) * om.DESC_BYTES + om.DESC_BYTES
            return s.frame(c, dets, ego=ego, desc_words={2: (det + 8) & 0xFFFFFFFF},
                           margins=False)
        if kind == "out_outside":
            return s.frame(c, dets, ego=ego, desc_words={6: other & 0xFFFFFFFF,
                                                         7: other >> 32}, margins=False)
        if kind == "dt_nan":
            return s.frame(c, dets, ego=ego, desc_words={8: 0x7FC00000}, margins=False)
        if kind == "bad_dets":
            def bad(rng):
                base = self.world.scan(rng, **self.scan)
                junk = [(0x7FC00000, 0.1, 0.0), (250.0, 0.0, 0.0), (60.0, 3.5, 0.0),
                        (0.5, 0.0, 0.0), (70.0, 0x7F800000, 1.0)]
                return base[:len(base) // 2] + junk + base[len(base) // 2:]
            return s.frame(c, bad, ego=ego, retries=40)
        if kind in ("desc_slverr", "desc_decerr", "det_slverr", "det_decerr"):
            area, resp = kind.split("_")
            area = "dets" if area == "det" else area
            return s.frame(c, dets, ego=ego, error=(area, "rd", resp), margins=False)
        if kind in ("out_slverr", "out_decerr"):
            return s.frame(c, dets, ego=ego, error=("out", "wr", kind.split("_")[1]),
                           margins=False)
        if kind == "param":
            s.set_params(c, r_min=300.0)
            res = s.frame(c, dets, ego=ego, margins=False)
            s.set_params(c, r_min=1.0)
            return res
        if kind == "soft_reset":
            res = self.good(margins=False)
            s.soft_reset(c)
            return res
        raise ValueError(kind)

    def step(self):
        """One good frame, or a fault every other call."""
        k = self.k
        self.k += 1
        if k % 2 == 0:
            return self.good()
        kind = self.FAULTS[(k // 2 + 5 * self.c) % len(self.FAULTS)]
        return self.fault(kind)


# ISOLATION
VICTIM = 0
VICTIM_FRAMES = 9
VICTIM_BUDGET_FRAME = 5


def victim_world():
    w = World(ego_speed=8.0, ego_yaw_rate=0.1)
    for j in range(6):
        w.add_target(25 + 14 * j, -0.6 + 0.24 * j, speed=3 + j, course=0.7 * j)
    return w


def isolation(name, crowd, wide, plan=None, seed=301):
    """The victim client runs alone or beside three flooders. plan replays
    the detection lists that the standalone run drew."""
    s = MultiScene(name, seed, latency=(0, 40), stall=20)
    s.meta = dict(kind="isolation", victim=VICTIM, pair=name.rsplit("_", 1)[0],
                  role="crowd" if crowd else "alone")
    s.setup_client(VICTIM)
    w = victim_world()
    flooders = []
    if crowd:
        flooders = [Flooder(s, f, 400 + f, wide=wide) for f in range(1, s.cfg.clients)]
        for fl in flooders:
            fl.good()
            fl.good()
    record = plan is None
    plan = [] if record else plan
    for k in range(VICTIM_FRAMES):
        if record:
            ego = w.step(0.1)
            chosen = {}

            def draw(rng):
                chosen["dets"] = w.scan(rng, sigma=(0.1, 0.01, 0.1), clutter=4)
                return chosen["dets"]
            dets = draw
        else:
            ego, dets = plan[k]
        if k == VICTIM_BUDGET_FRAME:
            s.budget_frame(VICTIM, dets if not record else draw(s.rng), 3, ego=ego)
            if record:
                plan.append((ego, chosen["dets"]))
        else:
            s.frame(VICTIM, dets, ego=ego, retries=40 if record else 1, margins=record)
            if record:
                plan.append((ego, chosen["dets"]))
        for fl in flooders:
            fl.step()
            fl.step()
        s.wait_client(VICTIM)
    if crowd:
        for fl in flooders:
            fl.good()
    res = s.model.frame_results(VICTIM)[VICTIM_BUDGET_FRAME]
    if res.status != om.STATUS_BUDGET:
        raise ScenarioError(f"{name}: the budget frame does not end with BUDGET")
    return s, plan


def isolation_pair(tag, wide):
    alone, plan = isolation(f"iso_{tag}_alone", False, wide)
    crowd, _ = isolation(f"iso_{tag}_crowd", True, wide, plan=plan)
    return [alone, crowd]


# DR-4: BUDGET WHILE LOAD READS ARE OUTSTANDING
def dr4_budget_load():
    s = MultiScene("dr4_budget_load", 311, latency=(0, 40), stall=20)
    s.setup_client(2)
    busy = [Flooder(s, f, 500 + f) for f in (0, 3)]
    s.frame(2, lambda rng: random_dets(rng, 110), margins=False)
    s.frame(2, lambda rng: random_dets(rng, 4), margins=False)
    for fl in busy:
        fl.good()
    s.wait_client(2)
    tracks = len(s.model.tracks[2].tracks)
    s.comment(f"client 2 holds {tracks} tracks; long list under high latency")
    s.cmds.append("axi_latency 150 250")
    s.budget_frame(2, lambda rng: random_dets(rng, s.cfg.detections), 40)
    s.frame(2, lambda rng: random_dets(rng, 30, r_lim=(20, 60)), margins=False)
    s.wait_client(2)
    s.cmds.append("axi_latency 0 40")
    for fl in busy:
        fl.good()
    w = World()
    for j in range(4):
        w.add_target(30 + 20 * j, 0.3 - 0.2 * j, speed=2, course=j)
    sc.run_world(s, 2, w, 3)
    return s


# DR-8: SOFT RESET IN MID-LOAD AND IN MID-PASS
def dr8_soft_reset():
    s = MultiScene("dr8_soft_reset", 312, latency=(0, 40), stall=20)
    s.setup_client(1)
    others = [Flooder(s, f, 600 + f) for f in (0, 2, 3)]
    s.frame(1, lambda rng: random_dets(rng, 40), margins=False)
    s.wait_client(1)

    s.comment("mid-LOAD: one completion held, a long frame and two queued")
    s.cmds.append("collect 1 0")
    s.frame(1, lambda rng: random_dets(rng, 8, r_lim=(20, 40)), margins=False)
    s.cmds.append("wait 40000")
    s.status_check(1, busy=0, queued=0, held=1)
    s.cmds.append("axi_latency 200 300")
    s.frame(1, lambda rng: random_dets(rng, s.cfg.detections), margins=False)
    s.frame(1, lambda rng: random_dets(rng, 20), margins=False)
    s.frame(1, lambda rng: random_dets(rng, 20), margins=False)
    s.cmds.append("wait 700")
    s.status_check(1, busy=1, held=1)
    s.settled[1] = len(s.frame_events(1)) - 3
    s.soft_reset(1, fate=ABORT)
    s.status_check(1, soft=1)
    s.cmds.append("axi_latency 0 40")
    s.cmds.append("collect 1 1")
    for fl in others:
        fl.good()
    s.wait_client(1)
    s.status_check(1, soft=0)

    s.comment("mid-pass: many tracks, then two queued")
    s.frame(1, lambda rng: random_dets(rng, 80), margins=False)
    s.wait_client(1)
    s.frame(1, lambda rng: random_dets(rng, 400), margins=False)
    s.frame(1, lambda rng: random_dets(rng, 10), margins=False)
    s.frame(1, lambda rng: random_dets(rng, 10), margins=False)
    s.cmds.append("wait 3000")
    s.status_check(1, busy=1)
    s.soft_reset(1, fate=ABORT)
    for fl in others:
        fl.good()
    s.wait_client(1)
    w = World()
    for j in range(5):
        w.add_target(20 + 15 * j, -0.4 + 0.2 * j, speed=1 + j, course=j)
    sc.run_world(s, 1, w, 3)
    for fl in others:
        fl.good()
    return s


# REPARTITION WHILE THE OTHERS RUN
def repartition():
    s = MultiScene("repartition", 313, latency=(0, 40), stall=20)
    flooders = {f: Flooder(s, f, 700 + f, targets=6, clutter=8) for f in (0, 1, 2)}
    s.setup_client(3)
    w3 = World()
    for j in range(10):
        w3.add_target(20 + 12 * j, -0.7 + 0.15 * j, speed=1, course=j)
    sc.run_world(s, 3, w3, 2)
    held = sorted(s.model.tracks[3].tracks)
    s.comment(f"client 3 holds slots {held}")
    for fl in flooders.values():
        fl.good()
    b3 = window(3)

    s.comment("refused: client enabled")
    s.stage(3, 448, 511, *b3)
    if not s.write(om.REG_COMMIT, 3):
        raise ScenarioError("repartition: commit of an enabled client accepted")

    s.comment("refused: frame in progress after disabling")
    ego = w3.step(0.1)
    s.frame(3, lambda rng: random_dets(rng, 600), ego=ego, margins=False)
    s.write(client_reg(3, om.REG_CTRL), 0)
    s.write_refused(om.REG_COMMIT, 3, "client 3 has a frame in progress")
    s.wait_client(3)
    s.read(client_reg(3, om.REG_STATUS), 0, 0x773)

    for fl in flooders.values():
        fl.good()
    s.comment("refused: overlap, empty range, range past the tracks, window")
    for first, last, base, limit in ((380, 400, *b3), (450, 449, *b3), (448, 512, *b3),
                                     (448, 511, window(0)[0] + 0x100, b3[1]),
                                     (448, 511, b3[0], 1 << s.cfg.addr_width),
                                     (448, 511, b3[1], b3[0])):
        s.stage(3, first, last, base, limit)
        if not s.write(om.REG_COMMIT, 3):
            raise ScenarioError("repartition: a bad commit was accepted")
    s.read(om.REG_ACTIVE_BASE + om.REG_PART_STRIDE * 3, 384)
    s.read(om.REG_ACTIVE_BASE + om.REG_PART_STRIDE * 3 + 4, 511)

    s.comment("accepted: client 3 gives up slots 384 to 447")
    s.stage(3, 448, 511, *b3)
    if s.write(om.REG_COMMIT, 3):
        raise ScenarioError("repartition: commit of client 3 refused")
    s.write(client_reg(3, om.REG_CTRL), CTRL_ENABLE)
    sc.run_world(s, 3, w3, 2)

    s.comment("accepted: client 2 takes slots 384 to 447 while 0, 1 and 3 run")
    for f in (0, 1):
        flooders[f].good()
    s.disable(2)
    s.stage(2, 256, 447, *window(2))
    if s.write(om.REG_COMMIT, 2):
        raise ScenarioError("repartition: commit of client 2 refused")
    s.write(client_reg(2, om.REG_CTRL), CTRL_ENABLE)
    res = s.frame(2, lambda rng: random_dets(rng, 140), margins=False)
    s.frame(3, lambda rng: w3.scan(rng), ego=w3.step(0.1), retries=40)
    reused = [sl for sl in s.model.tracks[2].tracks if sl in held]
    if res.births != 140 or not reused:
        raise ScenarioError("repartition: no birth in a former slot of client 3")
    s.comment(f"client 2 born into former slots of client 3: {reused}")
    s.frame(2, lambda rng: random_dets(rng, 6, r_lim=(195.0, 199.0)), margins=False)
    for f in (0, 1):
        flooders[f].good()
    return s


# QUEUE LIMITS, REFUSED PUSHES AND PPROT
def queue_limits():
    s = MultiScene("queue_limits", 314, latency=(0, 40), stall=20)
    s.plain = True
    s.meta["refused_exact"] = [1]
    w0 = World()
    for j in range(4):
        w0.add_target(30 + 15 * j, 0.2 * j - 0.3, speed=2, course=j)
    s.setup_client(0)
    s.setup_client(1)
    small = lambda rng: random_dets(rng, 6, r_lim=(20, 80))  # noqa: E731

    s.comment("pushes while disabled")
    s.write(client_reg(1, om.REG_CTRL), 0)
    if not s.push(1, window(1)[0] + 0x40):
        raise ScenarioError("queue_limits: push to a disabled client accepted")
    s.write(client_reg(1, om.REG_CTRL), CTRL_ENABLE)

    s.comment("descriptor queue full while the global enable is off")
    s.enable(0)
    for _ in range(s.cfg.desc_queue_depth):
        s.frame(1, small, margins=False)
    s.status_check(1, busy=0, queued=s.cfg.desc_queue_depth)
    s.refused_push(1, window(1)[0] + 0x40, "descriptor queue full")
    s.comment("PPROT on the global page")
    if not s.write(om.REG_ENABLE, 1, pprot=0):
        raise ScenarioError("queue_limits: unprivileged enable accepted")
    s.read(om.REG_ENABLE, 0)
    s.enable(1)

    s.comment("unprivileged global writes with frames running")
    s.wait_client(1)
    sc.run_world(s, 0, w0, 1)
    s.frame(1, small, margins=False)
    for addr, data in ((om.REG_ENABLE, 0), (om.REG_WEIGHT_BASE + 4, 7), (om.REG_QUANTUM, 5),
                       (om.REG_COMMIT, 1), (om.REG_FAULT, 0xF), (om.REG_STAGE_BASE, 3)):
        for pprot in (0, 2):
            if not s.write(addr, data, pprot=pprot):
                raise ScenarioError("queue_limits: unprivileged global write accepted")
    s.read(om.REG_ENABLE, 1)
    s.read(om.REG_WEIGHT_BASE + 4, 1)
    s.read(om.REG_QUANTUM, 128)
    s.read(om.REG_STAGE_BASE, 0)
    if s.write(client_reg(1, om.REG_IRQ_ENABLE), 1, pprot=0):
        raise ScenarioError("queue_limits: unprivileged client write refused")
    sc.run_world(s, 0, w0, 1)
    s.settle()

    s.comment("completion reservation: four held, none queued")
    s.cmds.append("collect 1 0")
    for _ in range(s.cfg.compl_queue_depth):
        s.frame(1, small, margins=False)
    s.cmds.append("wait 100000")
    s.status_check(1, busy=0, queued=0, held=s.cfg.compl_queue_depth)
    s.refused_push(1, window(1)[0] + 0x40, "no completion entry to reserve")
    s.cmds.append("expect_irq 1 1")
    s.cmds.append("collect 1 1")
    s.wait_client(1)
    s.frame(1, small, margins=False)
    s.wait_client(1)

    s.comment("three held and one queued")
    s.cmds.append("collect 1 0")
    for _ in range(s.cfg.compl_queue_depth - 1):
        s.frame(1, small, margins=False)
    s.cmds.append("wait 80000")
    s.enable(0)
    s.frame(1, small, margins=False)
    s.status_check(1, busy=0, queued=1, held=s.cfg.compl_queue_depth - 1)
    s.refused_push(1, window(1)[0] + 0x40, "reservation with one queued")
    s.enable(1)
    s.cmds.append("collect 1 1")
    s.wait_client(1)

    s.comment("pushes while a soft reset waits for a slow read")
    s.cmds.append("axi_latency 400 400")
    s.frame(1, small, margins=False)
    s.cmds.append("wait 40")
    s.soft_reset(1, fate=ABORT)
    s.refused_push(1, window(1)[0] + 0x40, "soft reset running")
    s.status_check(1, soft=1)
    s.write(client_reg(1, om.REG_CTRL), CTRL_ENABLE | CTRL_SOFT_RESET)
    s.refused_push(1, window(1)[0] + 0x40, "soft reset running")
    s.wait_client(1)
    s.cmds.append("axi_latency 0 40")
    s.status_check(1, soft=0, busy=0, queued=0, held=0)
    s.frame(1, small, margins=False)
    s.frame(1, small, margins=False)
    sc.run_world(s, 0, w0, 1)
    return s


# PARAMETERS ARE COPIED AT PUSH
def param_copy():
    s = MultiScene("param_copy", 315, latency=(0, 40), stall=20)
    s.setup_client(0, params=dict(gamma=9.0))
    flooders = [Flooder(s, f, 800 + f) for f in (1, 2, 3)]
    z0 = (40.0, 0.1, -2.0)
    s.frame(0, [z0], margins=False)
    s.wait_client(0)
    # a detection whose distance lies between the two gates
    trk = copy.deepcopy(s.model.tracks[0])
    part = s.model.active[0]
    chosen = None
    for offset in np.arange(2.0, 6.0, 0.05):
        z1 = (40.0 + float(offset), 0.1, -2.0)
        probe = om.Memory()
        probe.words = dict(s.mem.words)
        addr = (window(0)[1] - 0xFFF) & ~127
        words = [om.DESC_MAGIC, 1, (addr + 64) & 0xFFFFFFFF, (addr + 64) >> 32, 1, 2,
                 (addr + 256) & 0xFFFFFFFF, (addr + 256) >> 32, om.bits32(0.1),
                 om.bits32(1.0), 0, 0, 0, 0, 0, 0]
        for wd, v in enumerate(words):
            probe.write32(addr + 4 * wd, v)
        for wd, v in enumerate(z1):
            probe.write32(addr + 64 + 4 * wd, om.bits32(v))
        res = om.run_frame(s.cfg, part, copy.deepcopy(trk), addr, s.model.params[0], probe)
        if res.tested and 11.0 < res.tested[0].d2 < 14.0:
            chosen = z1
            break
    if chosen is None:
        raise ScenarioError("param_copy: no detection between the gates")
    for fl in flooders:
        fl.good()
        fl.good()
    s.comment("D1 with GAMMA 9, then GAMMA 16, then D2")
    d1 = s.frame(0, [chosen], margins=False)
    s.set_params(0, gamma=16.0)
    d2 = s.frame(0, [(chosen[0] + 0.3, 0.1, -2.0)], margins=False)
    if d1.matches or d1.births != 1:
        raise ScenarioError("param_copy: D1 associated under GAMMA 9")
    if not d2.matches:
        raise ScenarioError("param_copy: D2 did not associate under GAMMA 16")
    for fl in flooders:
        fl.good()
    return s


# RESETS
def resets():
    s = MultiScene("resets", 316, latency=(40, 60), stall=10)
    worlds = {}
    for c in range(s.cfg.clients):
        s.setup_client(c)
        w = World()
        for j in range(5):
            w.add_target(20 + 25 * j, -0.5 + 0.25 * j + 0.05 * c, speed=1 + c, course=j)
        worlds[c] = w
        sc.run_world(s, c, w, 2)
    s.settle()
    s.comment("rst with a frame of every client in flight")
    for c in range(s.cfg.clients):
        sc.run_world(s, c, worlds[c], 1)
    s.cmds.append("wait 20")
    s.hard_reset(4)
    s.read(om.REG_ENABLE, 0)
    s.read(om.REG_ACTIVE_BASE + 8, 0)
    s.enable(1)
    for c in range(s.cfg.clients):
        s.read(client_reg(c, om.REG_FRAMES), 0)
        s.setup_client(c)
    for c in range(s.cfg.clients):
        sc.run_world(s, c, worlds[c], 2)
    s.settle()
    for victim in range(s.cfg.clients):
        s.comment(f"soft reset of client {victim} in mid-traffic")
        for c in range(s.cfg.clients):
            sc.run_world(s, c, worlds[c], 1)
        s.frame(victim, lambda rng: random_dets(rng, 300), margins=False)
        s.cmds.append("wait 200")
        s.soft_reset(victim)
        for c in range(s.cfg.clients):
            sc.run_world(s, c, worlds[c], 1)
        s.settle()
    for c in range(s.cfg.clients):
        sc.run_world(s, c, worlds[c], 1)
    return s


# FAIR SHARE
FAIR_WEIGHTS = (4, 2, 1, 1)
FAIR_WINDOW = 20_000
FAIR_PERIOD = 500
FAIR_TOLERANCE = 5.0      # percentage points
FAIR_ROUNDS = 5


def fairshare(name, wide):
    s = MultiScene(name, 317 + wide, latency=(0, 40), stall=20)
    s.meta = dict(kind="fairshare", weights=list(FAIR_WEIGHTS), window=FAIR_WINDOW,
                  tolerance=FAIR_TOLERANCE)
    flooders = []
    for c, weight in enumerate(FAIR_WEIGHTS):
        s.write(om.REG_WEIGHT_BASE + 4 * c, weight)
        flooders.append(Flooder(s, c, 900 + c, wide=wide, targets=12, clutter=20))
    s.cmds.append(f"sample_cycles {FAIR_PERIOD}")
    # Fill every queue, then push in the order in which slots should free
    # up, so that the single command thread never waits on a slow client
    # while a fast one runs dry.
    depth = s.cfg.compl_queue_depth
    order = [(0, c) for c in range(len(FAIR_WEIGHTS)) for _ in range(depth)]
    order += sorted(((k + 1) / w, c) for c, w in enumerate(FAIR_WEIGHTS)
                    for k in range(FAIR_ROUNDS * w - depth))
    for _, c in order:
        flooders[c].good(margins=False)
    s.settle()
    s.cmds.append("sample_cycles 0")
    return s


# FRAME TIME
PERF_TRACKS = 256
PERF_DETS = 1024
PERF_WINDOW_DETS = 32
PERF_LIMIT = 200_000
PERF_PARAMS = dict(p0_pos=0.05, p0_vel=0.25, p0_acc=0.25, q=0.1, mnk=0x332)


def window_load(s, c, dets, dt):
    """Largest number of detections in any track's range window."""
    ar = om.Arith(np.float64)
    params = s.model.params[c]
    gamma = om.f32(params[4])
    var_r = om.f32(params[0])
    A, Q = ar.transition(dt, 1.0, 0.0, om.f32(params[3]))
    ranges = np.array([d[0] for d in dets])
    worst = 0
    for trk in s.model.tracks[c].tracks.values():
        xp = A @ trk.x
        Pp = A @ trk.P @ A.T + Q
        r_hat, _, H = ar.measure(xp, 0.0, 0.0)
        s11 = float(H[0] @ Pp @ H[0].T) + var_r
        w = math.sqrt(gamma * s11)
        worst = max(worst, int(np.sum((ranges >= r_hat - w) & (ranges <= r_hat + w))))
    return worst


# REGISTRY
def _single(fn):
    return lambda: [fn()]


GROUPS = {
    "test-multi": {
        "iso_equal": lambda: isolation_pair("equal", False),
        "iso_wide": lambda: isolation_pair("wide", True),
        "dr4_budget_load": _single(dr4_budget_load),
        "dr8_soft_reset": _single(dr8_soft_reset),
        "repartition": _single(repartition),
        "queue_limits": _single(queue_limits),
        "param_copy": _single(param_copy),
        "resets": _single(resets),
    },
}


def build(group, names, out_dir):
    made = []
    for name in names:
        for scene in GROUPS[group][name]():
            made.append((scene.name, scene.finish(out_dir), scene))
    return made
