import copy
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import run_e2e as e2e  # noqa: E402
import scenarios as sc  # noqa: E402
from scenarios import ScenarioError  # noqa: E402
from scenarios_buffers import BufferScene  # noqa: E402
from scenarios_ends import BUILDS  # noqa: E402
import scenarios_multi as sm  # noqa: E402
from scenarios_multi import ABORT, Flooder  # noqa: E402

sys.path.insert(0, str(HERE.parent / "perf"))
import step_report  # noqa: E402

CLIENT = 0
PARAMS = dict(r_min=0.0, r_max=1000.0, mnk=0xF81)
LONG_LIST = 256
LIST_BURSTS = 17          # 16 of 16 beats and one more at a 4 KB page
BURST_BYTES = 128
PAGE_BYTES = 4096

# A burst that has begun (taken by the bus manager for its partition check)
# is offered in the cycle after the address ahead of it is accepted, so how
# long after the end of its frame it appears depends on the address READY.
# These scenes hold only RVALID or BVALID, and allow it this many cycles.
GRACE = 4

WAIT_LIMIT = 200_000
STILL_SPAN = sm.STEP_MAX
STILL_LIMIT = 20_000

BUDGET_LIST = 100
BUDGET_LIST_HOLD = 1500
BUDGET_LIST_DELAYS = (48, 72, 120)

RESET_LIST_HOLD = 1200
RESET_LIST_DELAYS = (12, 22, 30)

BIRTHS = 12
RECORDS_BEGUN = 4
BUDGET_RECORDS = 425
B_HOLD = 1_000_000
B_RELEASE = 400

LIST_WATCH = 0
RECORD_WATCH = 1

# The reset client takes one quantum a turn and the busy client fifteen, so
# the busy client's turn outlasts the latest release of the held responses.
TURN_CLIENT = 3
BUSY_CLIENT = 1
OTHER_CLIENTS = (0, 2)
QUANTUM = 128
WEIGHTS = {TURN_CLIENT: 1, BUSY_CLIENT: 15}
BUSY_FRAMES = 4
TURN_SPAN = 80
TURN_LIMIT = 20_000
TURN_RELEASES = (400, 700, 1000)
TURN_ENGINE = sc.client_reg(TURN_CLIENT, om.REG_ENGINE_CYCLES)

# The step probe counts from the release of the power-on reset, which the
# testbench holds for its first 8 cycles.
STEP_LOG_OFFSET = 8


# SCENE
class LateScene(BufferScene):
    """One client and a memory that answers at once. A held response channel
    keeps bursts outstanding across the end of a frame, by BUDGET or by a
    soft reset, and the scene checks the bursts that start after it."""

    def __init__(self, name, seed, variant):
        super().__init__(name, seed, latency=(0, 0), stall=0, cfg=copy.copy(BUILDS[variant]))
        self.variant = variant
        self.premises = []        # (watch, log line, cycles after it, what)
        self.begun = None         # (out address, model records, values) of a stopped frame
        self.out_dir = None

    def split_list(self, c, burst):
        """Move the next frame so that its list crosses a 4 KB page in the
        middle of the given burst, counted from 1."""
        page = -(-(self.next_addr[c] + om.DESC_BYTES + PAGE_BYTES) // PAGE_BYTES) * PAGE_BYTES
        det = page - BURST_BYTES * (burst - 1) - BURST_BYTES // 2
        self.next_addr[c] = det - om.DESC_BYTES
        return self.next_det_addr(c)

    def next_out_addr(self, c):
        det = self.next_det_addr(c)
        return -(-(det + sc.DET_AREA) // om.RECORD_BYTES) * om.RECORD_BYTES

    def out_range(self, c, frame):
        desc = self.frame_events(c)[frame]["addr"]
        out = self.mem.read32(desc + 24) | (self.mem.read32(desc + 28) << 32)
        cap = self.mem.read32(desc + 20)
        return out, out + om.RECORD_BYTES * max(cap, 1) - 1

    def watch(self, index, kind, low, high):
        self.cmds.append(f"watch {index} {kind} 0x{low:x} 0x{high:x}")

    def forbid(self, kind, low, high, grace):
        self.cmds.append(f"forbid {kind} 0x{low:x} 0x{high:x} {grace}")

    def finish(self, out_dir):
        self.out_dir = Path(out_dir)
        for index, _, _, _ in self.premises:
            self.cmds.append(f"watch_log {index}")
        return super().finish(out_dir)

    # CHECKS
    def extra_check(self, result):
        problems, lines = [], []
        path = self.out_dir / f"{self.name}.log"
        hits, marks = {}, {}
        for line in path.read_text().splitlines():
            tok = line.split()
            if tok[:1] == ["HITS"]:
                hits[int(tok[1])] = [int(x) for x in tok[2:]]
            elif tok[:1] in (["HOLD"], ["SOFT_RESET"], ["STILL"]):
                marks.setdefault(tok[0], []).append(int(tok[2]))
        for index, mark, offset, what in self.premises:
            if index not in hits or mark not in marks:
                problems.append(f"premise: no HITS {index} or {mark} line in the log")
                continue
            at = marks[mark][0] + offset
            before = [h for h in hits[index] if h <= at]
            when = f"{offset} cycles after the {mark} line" if offset else f"the {mark} line"
            lines.append(f"{what}: {len(before)} up to cycle {at} ({when}), "
                         f"{len(hits[index]) - len(before)} after")
            if index == LIST_WATCH and not 0 < len(before) < LIST_BURSTS:
                problems.append(f"premise: {len(before)} list bursts up to {when}, "
                                f"the list must be under way")
            if index == RECORD_WATCH and len(before) != RECORDS_BEGUN:
                problems.append(f"premise: {len(before)} record bursts up to {when}, "
                                f"expected {RECORDS_BEGUN}")
        if self.begun is not None:
            problems += self.check_records(result["log"]["mem"], lines)
        return problems, lines

    def check_records(self, logmem, lines):
        """Records whose burst began are the model's, and the area of the
        dropped ones keeps its canaries."""
        out, records, values = self.begun
        problems = []
        stats = dict(pos_err=0.0, cov_err=0.0)
        for n in range(BIRTHS + 1):
            addr = out + om.RECORD_BYTES * n
            got = e2e.block_record(logmem, addr)
            if got is None:
                problems.append(f"record {n} at {addr:#x} was not dumped")
            elif n < RECORDS_BEGUN:
                problems += e2e.compare_record(records[n], values[n], got, f"record {n}", stats)
            elif got != canary_words(n):
                problems.append(f"record {n} at {addr:#x} was written, its burst had not begun")
        lines.append(f"records 0 to {RECORDS_BEGUN - 1} checked against the model, "
                     f"{RECORDS_BEGUN} to {BIRTHS} against their canaries")
        return problems


def canary_words(n):
    values = [sc.CANARY | (n << 8) | b for b in range(om.RECORD_BYTES // 8)]
    return [w for v in values for w in (v & 0xFFFFFFFF, v >> 32)]


def outstanding_at(delay):
    """The last list burst issued by a hold that starts delay cycles after
    the first one. Data returns a beat a cycle, so delay // 16 bursts have
    returned and four more are outstanding. The list crosses its 4 KB page
    in this burst, which the block cannot issue whole, so that the rest of
    it is still to be issued when the frame ends."""
    return 4 + delay // 16


def line_of(count, first, step, azimuth=0.3):
    return [(first + step * i, azimuth, 0.0) for i in range(count)]


def ten_tracks(s):
    s.setup_client(CLIENT, params=PARAMS)
    res = s.frame(CLIENT, line_of(10, 20.0, 30.0), margins=False)
    if res.births != 10:
        raise ScenarioError(f"{s.name}: {res.births} births, expected 10")
    s.wait_client(CLIENT)


def recovery(s):
    s.comment("a frame after the end runs on no tracks")
    res = s.frame(CLIENT, line_of(6, 15.0, 20.0, azimuth=-0.4), margins=False)
    if res.births != 6:
        raise ScenarioError(f"{s.name}: recovery frame gave {res.births} births")
    s.wait_client(CLIENT)


# BUDGET END WHILE THE OWN LIST IS READ
def budget_list(name, variant, delay):
    """The second frame reads 256 detections and passes its BUDGET in its
    first PREDICT. Read data is held from a set time after its first list
    burst, longer than the frame lives, and the list crosses a page in the
    last burst issued before the hold. No list burst may start once the
    held data returns."""
    s = LateScene(name, 371, variant)
    ten_tracks(s)
    det = s.split_list(CLIENT, outstanding_at(delay))
    last = det + om.DET_BYTES * LONG_LIST - 1
    s.comment(f"list at 0x{det:x}, read data held {BUDGET_LIST_HOLD} cycles from {delay} "
              f"cycles after its first burst")
    s.watch(LIST_WATCH, "ar", det, last)
    s.budget_end(CLIENT, line_of(LONG_LIST, 5.0, 0.9, azimuth=-0.5), BUDGET_LIST, cap=0)
    s.cmds.append(f"wait_watch {LIST_WATCH} 1 {delay} {WAIT_LIMIT}")
    s.cmds.append(f"axi_hold r {BUDGET_LIST_HOLD}")
    s.forbid("ar", det, last, BUDGET_LIST_HOLD)
    s.premises.append((LIST_WATCH, "HOLD", BUDGET_LIST_HOLD, "list bursts"))
    s.wait_client(CLIENT)
    recovery(s)
    return s


# SOFT RESET WHILE THE NEXT LIST IS READ
def reset_list(name, variant, delay):
    """Frame A runs on ten tracks and frame B is queued behind it. Read data
    is held from B's first list burst, B's list crosses a page in its
    fourth burst, and the soft reset follows. No burst of B's list may start
    after the reset, and no record of either frame."""
    s = LateScene(name, 372, variant)
    ten_tracks(s)
    s.frame(CLIENT, line_of(40, 22.0, 4.0, azimuth=-0.2), margins=False)
    det = s.split_list(CLIENT, outstanding_at(0))
    last = det + om.DET_BYTES * LONG_LIST - 1
    s.comment(f"B's list at 0x{det:x}, read data held {RESET_LIST_HOLD} cycles from its "
              f"first burst, soft reset {delay} cycles after it")
    s.watch(LIST_WATCH, "ar", det, last)
    s.frame(CLIENT, line_of(LONG_LIST, 5.0, 0.9, azimuth=-0.5), margins=False)
    s.cmds.append(f"wait_watch {LIST_WATCH} 1 0 {WAIT_LIMIT}")
    s.cmds.append(f"axi_hold r {RESET_LIST_HOLD}")
    s.cmds.append(f"wait_watch {LIST_WATCH} 1 {delay} {WAIT_LIMIT}")
    s.soft_reset(CLIENT, fate=ABORT)
    s.forbid("ar", det, last, GRACE)
    for frame in (1, 2):
        s.forbid("aw", *s.out_range(CLIENT, frame), GRACE)
    s.premises.append((LIST_WATCH, "SOFT_RESET", GRACE, "B's list bursts"))
    s.wait_client(CLIENT)
    recovery(s)
    return s


# RECORDS THAT WAIT FOR WRITE RESPONSES
def birth_frame(s, budget):
    """Twelve births with write responses held from the push, so that four
    record bursts wait for their responses and the births behind them wait
    for room. Record 5 on must never start."""
    out = s.next_out_addr(CLIENT)
    area = out + om.RECORD_BYTES * BIRTHS - 1
    for n in range(BIRTHS + 1):
        for b in range(om.RECORD_BYTES // 8):
            s.mem.write64(out + om.RECORD_BYTES * n + 8 * b, sc.CANARY | (n << 8) | b)
    s.comment(f"records at 0x{out:x}, write responses held from the push")
    s.watch(RECORD_WATCH, "aw", out, area)
    s.forbid("aw", out + om.RECORD_BYTES * RECORDS_BEGUN, area, 0)
    s.cmds.append(f"axi_hold b {B_HOLD}")
    dets = line_of(BIRTHS, 10.0, 9.0)
    if budget:
        res = s.budget_end(CLIENT, dets, budget)
    else:
        res = s.frame(CLIENT, dets, margins=False)
    ev = s.frame_events(CLIENT)[-1]
    full = om.run_frame(s.cfg, ev["part"], copy.deepcopy(ev["before"]), ev["addr"],
                        ev["params"], s.mem)
    if full.births != BIRTHS or full.out_addr != out:
        raise ScenarioError(f"{s.name}: {full.births} births at 0x{full.out_addr:x}")
    s.begun = (out, full.records[:RECORDS_BEGUN], full.record_values[:RECORDS_BEGUN])
    if not any(dump[2] == out for dump in s.outputs):
        s.outputs.append((CLIENT, len(s.frame_events(CLIENT)) - 1, out, BIRTHS + 1))
    s.cmds.append(f"wait_watch {RECORD_WATCH} {RECORDS_BEGUN} 0 {WAIT_LIMIT}")
    s.cmds.append(f"wait_still {CLIENT} {STILL_SPAN} {STILL_LIMIT}")
    return res, out, area


def reset_records(name, variant):
    """A soft reset while the block waits for room for its records ends the
    frame at once. No record burst may start after it."""
    s = LateScene(name, 373, variant)
    s.setup_client(CLIENT, params=PARAMS)
    _, out, area = birth_frame(s, 0)
    s.soft_reset(CLIENT, fate=ABORT)
    s.forbid("aw", out, area, GRACE)
    s.premises.append((RECORD_WATCH, "SOFT_RESET", 0, "record bursts"))
    s.cmds.append(f"wait {B_RELEASE}")
    s.cmds.append("axi_hold b 0")
    s.wait_client(CLIENT)
    recovery(s)
    return s


def budget_records(name, variant):
    """The eighth birth passes BUDGET while four record bursts wait for
    their responses. The records behind them are dropped."""
    s = LateScene(name, 374, variant)
    s.setup_client(CLIENT, params=PARAMS)
    birth_frame(s, BUDGET_RECORDS)
    s.premises.append((RECORD_WATCH, "STILL", 0, "record bursts"))
    s.cmds.append("axi_hold b 0")
    s.wait_client(CLIENT)
    recovery(s)
    return s


# SOFT RESET WHILE ANOTHER CLIENT'S TURN RUNS
class TurnScene(LateScene):
    """Four clients. The reset client waits for its turn behind a busy
    client, with four record bursts outstanding and more records held in
    the block, when its soft reset is written."""

    def __init__(self, name, seed, variant):
        super().__init__(name, seed, variant)
        self.meta["steps"] = True

    def extra_check(self, result):
        problems, lines = super().extra_check(result)
        text = (self.out_dir / f"{self.name}.log").read_text().splitlines()
        engine = f"0x{TURN_ENGINE:08x}"
        readings, reset, release = [], None, None
        for line in text:
            tok = line.split()
            if tok[:2] == ["READ", engine]:
                readings.append(int(tok[2], 0))
            elif tok[:2] == ["SOFT_RESET", str(TURN_CLIENT)] and reset is None:
                reset = int(tok[2])
            elif tok[:2] == ["HOLD", "b"] and tok[3:5] == ["0", str(TURN_CLIENT)]:
                release = int(tok[2])
        if reset is None or release is None or len(readings) != 3:
            return problems + ["premise: no SOFT_RESET line, no release of the held "
                               "responses or not three ENGINE_CYCLES readings"], lines
        completions = result["log"]["compl"].get(TURN_CLIENT, [])
        aborted = [(cycle, words) for cycle, words in completions
                   if words[1] & 0xF == om.STATUS_ABORTED]
        lines.append(f"soft reset at cycle {reset}, write responses released at cycle "
                     f"{release} ({release - reset} cycles later)")
        problems += self.step_premises(reset, release, aborted[0][0] if aborted else None, lines)

        before, at_reset, after = readings
        lines.append(f"ENGINE_CYCLES of client {TURN_CLIENT}: {before} before the push, "
                     f"{at_reset} just after the soft reset, {after} after the ABORTED "
                     f"completion")
        if after != at_reset:
            problems.append(f"ENGINE_CYCLES of client {TURN_CLIENT} rose by "
                            f"{(after - at_reset) & 0xFFFFFFFF} after the soft reset")
        if not aborted:
            problems.append(f"no ABORTED completion of client {TURN_CLIENT}")
        else:
            charged = aborted[0][1][5]
            counted = (at_reset - before) & 0xFFFFFFFF
            lines.append(f"ABORTED completion charged {charged} cycles, {counted} counted up "
                         f"to the soft reset")
            if charged != counted:
                problems.append(f"ABORTED completion charged {charged} cycles, {counted} were "
                                f"counted up to the soft reset")
        return problems, lines

    def step_premises(self, reset, release, aborted, lines):
        """From the step log: no step of the reset client was in progress
        at the reset, at least one birth record waited in the block, and the
        busy client alone ran steps until the responses came back."""
        path = self.out_dir / f"{self.name}.steps"
        try:
            steps = step_report.parse(path)
        except (OSError, ValueError) as err:
            return [f"premise: step log: {err}"]
        for st in steps:
            st["start"] += STEP_LOG_OFFSET
            st["end"] += STEP_LOG_OFFSET
        own = [st for st in steps if st["client"] == TURN_CLIENT and st["start"] < reset]
        births = sum(1 for st in own if st["kind"] == "StepBirth")
        later = [st["start"] for st in steps if st["client"] == TURN_CLIENT
                 and reset <= st["start"] and (aborted is None or st["start"] < aborted)]
        between = [st for st in steps if reset <= st["start"] < release]
        lines.append(f"client {TURN_CLIENT}: {births} BIRTH steps before the soft reset, "
                     f"the last ending at cycle {own[-1]['end'] if own else None}, and "
                     f"steps from the reset to the ABORTED completion at cycles {later}")
        problems = []
        if any(st["end"] >= reset for st in own):
            problems.append(f"premise: a step of client {TURN_CLIENT} was in progress at "
                            f"the soft reset")
        if births <= RECORDS_BEGUN:
            problems.append(f"premise: {births} births before the soft reset, so no record "
                            f"waited in the block")
        if not between or any(st["client"] != BUSY_CLIENT for st in between):
            clients = sorted({st["client"] for st in between})
            problems.append(f"premise: steps of clients {clients} ran between the soft reset "
                            f"and the release, not of client {BUSY_CLIENT} alone")
        return problems


def reset_turn(name, variant, release):
    """The reset client's BIRTH pass waits for its next turn behind the
    busy client, with write responses held. Its soft reset ends the frame at
    once, so no burst of the frame may start after it, and neither the
    completion nor ENGINE_CYCLES may be charged another step. The responses
    return while the busy client's turn still runs."""
    s = TurnScene(name, 375, variant)
    c = TURN_CLIENT
    s.write(om.REG_QUANTUM, QUANTUM)
    for client, weight in WEIGHTS.items():
        s.write(om.REG_WEIGHT_BASE + 4 * client, weight)
    others = [Flooder(s, k, 760 + k, targets=4, clutter=2) for k in OTHER_CLIENTS]
    busy = Flooder(s, BUSY_CLIENT, 761, targets=40, clutter=4)
    s.setup_client(c, params=PARAMS)
    for fl in others:
        fl.good()
    s.settle()

    s.comment(f"client {BUSY_CLIENT} backlogged, client {c} with write responses held")
    for _ in range(BUSY_FRAMES):
        busy.good()
    engine = f"apb_log 0x{TURN_ENGINE:04x}"
    s.cmds.append(engine)
    out = s.next_out_addr(c)
    area = out + om.RECORD_BYTES * BIRTHS - 1
    s.watch(RECORD_WATCH, "aw", out, area)
    s.forbid("aw", out + om.RECORD_BYTES * RECORDS_BEGUN, area, 0)
    s.cmds.append(f"axi_hold b {B_HOLD} {c}")
    res = s.frame(c, line_of(BIRTHS, 10.0, 9.0), margins=False)
    if res.births != BIRTHS or res.out_addr != out:
        raise ScenarioError(f"{s.name}: {res.births} births at 0x{res.out_addr:x}")
    s.begun = (out, res.records[:RECORDS_BEGUN], res.record_values[:RECORDS_BEGUN])
    desc = s.frame_events(c)[-1]["addr"]
    det_last = desc + om.DESC_BYTES + sc.DET_AREA - 1

    s.cmds.append(f"wait_watch {RECORD_WATCH} {RECORDS_BEGUN} 0 {WAIT_LIMIT}")
    s.cmds.append(f"wait_turn {c} {BUSY_CLIENT} {TURN_SPAN} {TURN_LIMIT}")
    s.soft_reset(c, fate=ABORT)
    s.forbid("aw", out, area, GRACE)
    s.forbid("ar", desc, det_last, GRACE)
    s.premises.append((RECORD_WATCH, "SOFT_RESET", 0, "record bursts"))
    s.cmds.append(engine)
    s.cmds.append(f"wait {release}")
    s.cmds.append(f"axi_hold b 0 {c}")
    s.wait_client(c)
    s.cmds.append(engine)

    s.comment("every client runs on")
    res = s.frame(c, line_of(6, 15.0, 20.0, azimuth=-0.4), margins=False)
    if res.births != 6:
        raise ScenarioError(f"{s.name}: recovery frame gave {res.births} births")
    for fl in others:
        fl.good()
    busy.good()
    s.settle()
    return s


# REGISTRY
def _single(fn, *args):
    return lambda: [fn(*args)]


def scenes(variant, suffix):
    table = {}
    for delay in BUDGET_LIST_DELAYS:
        name = f"late_budget_list_{delay}{suffix}"
        table[name] = _single(budget_list, name, variant, delay)
    for delay in RESET_LIST_DELAYS:
        name = f"late_reset_list_{delay}{suffix}"
        table[name] = _single(reset_list, name, variant, delay)
    if variant == "min":
        for name, fn in ((f"late_reset_records{suffix}", reset_records),
                         (f"late_budget_records{suffix}", budget_records)):
            table[name] = _single(fn, name, variant)
    if variant != "min":
        table.update(turn_scenes(variant, suffix))
    return table


def turn_scenes(variant, suffix):
    table = {}
    for release in TURN_RELEASES:
        name = f"late_reset_turn_{release}{suffix}"
        table[name] = _single(reset_turn, name, variant, release)
    return table


GROUPS = {
    "resets": scenes("default", ""),
    "resets-min": scenes("min", "_min"),
    "resets-mixed": turn_scenes("mixed", "_mixed"),
}
