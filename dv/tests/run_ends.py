import argparse
import json
import math
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import run_e2e as e2e  # noqa: E402
import scenarios as sc  # noqa: E402
import scenarios_ends as se  # noqa: E402

# BOUNDS SECTION
STEP_MAX = 300            # S, the longest step in cycles
TURN_EXTRA = 12           # per turn of another client, added to S
STEP_EXTRA = 7            # per step of the frame, added to S
LOAD_TURNS = 4            # L is counted four times per list burst
LIST_DETS_PER_BURST = 8
LIST_EXTRA_BURSTS = 4
RECORD_BEATS = om.RECORD_BYTES // 8
BURST_BEATS = 16

DEFAULT_QUANTUM = 128
DEFAULT_WEIGHT = 1
STATUS_DESC_ERRORS = (om.STATUS_DESC_ERROR, om.STATUS_PARAM_ERROR)


# COMMAND FILE
def number(text):
    return int(text, 0)


def command_settings(cmd_path, clients):
    """Walk the command file. Returns per client the settings at each
    accepted push and the waits, as positions in the command list, and the
    settings after every command."""
    state = dict(latency=0, enable=0, quantum=DEFAULT_QUANTUM, weight=[DEFAULT_WEIGHT] * clients,
                 collect=[True] * clients, rst=0)
    timeline = []
    pushes = {c: [] for c in range(clients)}
    waits = {c: [] for c in range(clients)}
    for raw in Path(cmd_path).read_text().splitlines():
        tok = raw.split("#", 1)[0].split()
        if not tok:
            continue
        op = tok[0]
        if op == "axi_latency":
            state["latency"] = number(tok[2])
        elif op == "rst":
            state.update(enable=0, quantum=DEFAULT_QUANTUM, weight=[DEFAULT_WEIGHT] * clients,
                         rst=state["rst"] + 1)
        elif op == "collect":
            state["collect"][number(tok[1])] = number(tok[2]) == 1
        elif op == "apb_write" and (len(tok) < 4 or number(tok[3]) == 0):
            addr, data = number(tok[1]), number(tok[2])
            if addr == om.REG_ENABLE:
                state["enable"] = data & 1
            elif addr == om.REG_QUANTUM:
                state["quantum"] = data & 0xFFFF
            elif om.REG_WEIGHT_BASE <= addr < om.REG_WEIGHT_BASE + 4 * clients:
                state["weight"][(addr - om.REG_WEIGHT_BASE) // 4] = data & 0xF
        elif op == "push_retry" or (op == "push" and (len(tok) < 4 or number(tok[3]) == 0)):
            pushes[number(tok[1])].append(len(timeline))
        elif op == "wait_compl":
            waits[number(tok[1])].append((len(timeline), number(tok[2])))
        timeline.append(dict(state, weight=list(state["weight"]), collect=list(state["collect"])))
    return pushes, waits, timeline


def span_settings(timeline, start, waits, count):
    """Settings from the push command to the wait that covers completion
    number count. An rst ends the span: a frame that survived it had
    completed before."""
    stop = next((p for p, n in waits if p >= start and n >= count), len(timeline) - 1)
    span = [timeline[start]]
    for item in timeline[start + 1:stop + 1]:
        if item["rst"] != timeline[start]["rst"]:
            break
        span.append(item)
    return span


# STEP LOG
def step_groups(path, clients):
    """Per client, the frames in the step log as (steps, cycles), and the
    longest step. A frame starts with its SETUP step."""
    if path is None or not Path(path).exists():
        return None, 0
    groups = {c: [] for c in range(clients)}
    longest = 0
    for line in Path(path).read_text().splitlines():
        tok = line.split()
        if len(tok) != 7 or tok[0] != "STEP":
            continue
        c, cycles = int(tok[2]), int(tok[3])
        longest = max(longest, cycles)
        if tok[1] == "StepSetup" or not groups[c]:
            groups[c].append([0, 0])
        groups[c][-1][0] += 1
        groups[c][-1][1] += cycles
    return groups, longest


# BOUND
def frame_bound(charge, steps, weights, client, quantum, latency, det_count, records):
    own = weights[client] * quantum
    turns = charge / own + 2
    others = sum(2 * w * quantum + STEP_MAX + TURN_EXTRA
                 for k, w in enumerate(weights) if k != client)
    load = LOAD_TURNS * latency * (det_count / LIST_DETS_PER_BURST + LIST_EXTRA_BURSTS)
    return turns * others + steps * (STEP_MAX + STEP_EXTRA) + load + RECORD_BEATS * records


def parse_log(path):
    log = dict(pushes={}, compl={}, passed=False)
    for line in Path(path).read_text().splitlines():
        tok = line.split()
        if tok[:1] == ["PUSH"] and len(tok) == 4 and tok[3] == "0":
            log["pushes"].setdefault(int(tok[1]), []).append(int(tok[2]))
        elif tok[:1] == ["COMPL"] and len(tok) == 9:
            log["compl"].setdefault(int(tok[1]), []).append(
                (int(tok[2]), [int(x, 0) for x in tok[3:9]]))
        elif line.strip() == "PASS":
            log["passed"] = True
    return log


def check_bound(exp_path, log_path, cmd_path, step_path=None):
    """Latency of every completion against the frame bound. Returns the
    problems, the frame rows and the reasons frames were left out."""
    exp = json.loads(Path(exp_path).read_text())
    log = parse_log(log_path)
    clients = exp["cfg"]["clients"]
    mem = load_memory(exp)
    pushes_cmd, waits, timeline = command_settings(cmd_path, clients)
    groups, longest = step_groups(step_path, clients)
    problems, rows, skipped = [], [], {}
    if not log["passed"]:
        problems.append("testbench did not print PASS")
    if longest > STEP_MAX:
        problems.append(f"a step of {longest} cycles, longer than S = {STEP_MAX}")
    for c_text, events in exp["clients"].items():
        c = int(c_text)
        frames = [ev for ev in events if ev["kind"] == "frame"]
        pushes = log["pushes"].get(c, [])
        compls = log["compl"].get(c, [])
        if len(pushes) != len(frames) or len(pushes_cmd[c]) != len(frames):
            problems.append(f"client {c}: {len(frames)} frames, {len(pushes)} PUSH lines, "
                            f"{len(pushes_cmd[c])} accepted push commands")
            continue
        group_at = 0
        last_compl = None
        k = 0
        for i, ev in enumerate(frames):
            if ev.get("fate") == "lost":
                continue
            if k >= len(compls):
                problems.append(f"client {c} frame {i}: no completion")
                break
            cycle, words = compls[k]
            k += 1
            push = pushes[i]
            start = push if last_compl is None or last_compl <= push else last_compl
            last_compl = cycle
            span = span_settings(timeline, pushes_cmd[c][i], waits[c], k)
            reason = None
            if any(not s["enable"] for s in span):
                reason = "global enable off"
            elif any(not s["collect"][c] for s in span):
                reason = "collector off"
            elif any(s["weight"] != span[0]["weight"] or s["quantum"] != span[0]["quantum"]
                     for s in span):
                reason = "weight or quantum changed"
            if reason:
                skipped[reason] = skipped.get(reason, 0) + 1
                continue

            status = words[1] & 0xF
            charge = words[5]
            # Without a step log, every step is taken as S long, which gives
            # the fewest steps the charge allows and so the smallest bound.
            fewest = math.ceil(charge / STEP_MAX)
            steps = fewest
            exact = charge == 0
            if groups is not None and charge:
                while group_at < len(groups[c]) and groups[c][group_at][1] != charge:
                    group_at += 1
                if group_at < len(groups[c]):
                    steps, exact = groups[c][group_at][0], True
                    group_at += 1
                else:
                    problems.append(f"client {c} frame {i}: no step group of charge {charge}")
            desc = om.read_descriptor(mem, ev["addr"])
            unread = words[0] == 0 or status in STATUS_DESC_ERRORS
            det_count = 0 if unread else desc[4]
            records = min(words[2] & 0xFFFF, desc[5]) if status == om.STATUS_OK else 0
            # A burst has returned with its last beat. Queueing behind other
            # bursts and stalls are not added, so L is the least it can be.
            first = max(s["latency"] for s in span)
            latency = first + BURST_BEATS - 1
            weights, quantum = span[0]["weight"], span[0]["quantum"]
            bound = frame_bound(charge, steps, weights, c, quantum, latency, det_count, records)
            strict = frame_bound(charge, fewest, weights, c, quantum, latency, det_count, records)
            early = frame_bound(charge, steps, weights, c, quantum, first, det_count, records)
            took = cycle - start
            row = dict(client=c, frame=i, start=start, compl=cycle, took=took, bound=bound,
                       ratio=took / bound, strict=took / strict, early=took / early,
                       charge=charge, steps=steps, exact=exact,
                       status=status, latency=latency, det_count=det_count, records=records)
            rows.append(row)
            if took > bound:
                problems.append(f"client {c} frame {i}: {took} cycles from cycle {start}, "
                                f"bound {bound:.0f} (charge {charge}, {steps} steps"
                                f"{'' if exact else ' at least'}, L {latency}, "
                                f"DET_COUNT {det_count}, {records} records, status {status})")
    return problems, rows, skipped


def load_memory(exp):
    mem = om.Memory()
    for line in Path(exp["mem"]).read_text().splitlines():
        addr, value = line.split()
        mem.write64(int(addr, 16), int(value, 16))
    return mem


def bound_summary(rows, skipped):
    if not rows:
        return "no frame checked"
    worst = max(rows, key=lambda r: r["ratio"])
    exact = sum(r["exact"] for r in rows)
    left = ", ".join(f"{n} {why}" for why, n in sorted(skipped.items())) or "none"
    strict = max(r["strict"] for r in rows)
    early = max(r["early"] for r in rows)
    return (f"{len(rows)} frames ({exact} with a known step count), worst "
            f"{worst['ratio']:.3f} of the bound (client {worst['client']} frame "
            f"{worst['frame']}: {worst['took']} of {worst['bound']:.0f} cycles), "
            f"{strict:.3f} with every step taken as S, {early:.3f} with L to the first beat, "
            f"left out: {left}")


def self_test_bound(folder, name, rows, out):
    """A copy of the log with the worst frame completing just past its
    bound must fail."""
    worst = max(rows, key=lambda r: r["ratio"])
    late = worst["start"] + math.ceil(worst["bound"] * 1.01)
    lines = (folder / f"{name}.log").read_text().splitlines()
    seen = -1
    for n, line in enumerate(lines):
        tok = line.split()
        if tok[:2] == ["COMPL", str(worst["client"])] and int(tok[2]) == worst["compl"]:
            lines[n] = " ".join(tok[:2] + [str(late)] + tok[3:])
            seen = n
            break
    out.mkdir(parents=True, exist_ok=True)
    bad = out / f"{name}.late.log"
    bad.write_text("\n".join(lines) + "\n")
    problems = check_bound(folder / f"{name}.json", bad, folder / f"{name}.cmd")[0]
    if seen < 0 or not problems:
        print(f"FAIL self-test: a completion past the bound in {bad} is not caught")
        return False
    print(f"PASS self-test: a completion past the bound is caught ({problems[0]})")
    return True


def run_bound(args):
    folder = Path(args.dir)
    names = args.names or sorted(p.stem for p in folder.glob("*.json"))
    if not names:
        print(f"FAIL no scenarios in {folder}")
        return 1
    failed = 0
    worst = 0.0
    tested = False
    for name in names:
        paths = [folder / f"{name}.{ext}" for ext in ("json", "log", "cmd")]
        missing = [str(p) for p in paths if not p.exists()]
        if missing:
            print(f"FAIL {name}: missing {' '.join(missing)}")
            failed += 1
            continue
        problems, rows, skipped = check_bound(*paths, folder / f"{name}.steps")
        if not rows:
            problems.append("no frame could be checked")
        failed += bool(problems)
        if rows and not tested:
            tested = True
            failed += not self_test_bound(folder, name, rows, Path(args.out))
        worst = max([worst] + [r["ratio"] for r in rows])
        print(f"{'FAIL' if problems else 'PASS'} {name}: {bound_summary(rows, skipped)}")
        for text in problems[:e2e.MAX_PROBLEMS]:
            print(f"  {text}")
    print(f"test-bound: {len(names) - failed} passed, {failed} failed, worst ratio {worst:.3f}")
    return 1 if failed else 0


# SCENARIOS OF THE PARAMETER ENDS
def run_sim(binary, cmd, log, steps, max_cycles):
    with open(log.with_suffix(".out"), "w") as fh:
        t0 = time.time()
        proc = subprocess.run([str(binary), f"+CMD={cmd}", f"+LOG={log}", f"+STEPLOG={steps}",
                               f"+MAX_CYCLES={max_cycles}"], stdout=fh, stderr=subprocess.STDOUT)
    return proc.returncode, time.time() - t0


def run_ends(args):
    build = Path(args.build)
    out = build / "scenarios"
    names = args.names or list(se.SCENARIOS)
    unknown = [n for n in names if n not in se.SCENARIOS]
    if unknown:
        print(f"FAIL unknown scenarios {unknown}")
        return 1
    made = sc.build(names, out, se.SCENARIOS)

    # The checker must pass the logs of the float32 shadow of the model
    failed = 0
    for name, _, scene in made:
        shadow = out / f"{name}.shadow.log"
        scene.shadow_log(shadow)
        problems = e2e.check(out / f"{name}.json", shadow)[0]
        if problems:
            failed += 1
            print(f"FAIL self-test {name}: {problems[0]}")
    print(f"self-test: {len(made) - failed} of {len(made)} shadow logs pass the checker")
    if args.self_test:
        return 1 if failed else 0

    def job(item):
        name, cmd, scene = item
        binary = build / "tb" / scene.variant / "obj" / "Vovf_tb_top"
        if scene.variant == "default":
            binary = Path(args.default_bin) if args.default_bin else build / "tb" / "obj" / "Vovf_tb_top"
        log = out / f"{name}.log"
        log.unlink(missing_ok=True)
        if not binary.exists():
            return name, (f"testbench binary {binary} is missing", 0.0)
        return name, run_sim(binary, cmd, log, out / f"{name}.steps", args.max_cycles)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        timing = dict(pool.map(job, made))

    xfailed = 0
    known = e2e.known_failures()
    for name, cmd, scene in made:
        log = out / f"{name}.log"
        rc, seconds = timing[name]
        stats = dict(records=0, frames=0, pos_err=0.0, cov_err=0.0)
        problems, notes, extra = [], [], []
        if isinstance(rc, str):
            problems.append(rc)
        elif not log.exists():
            problems.append(f"no log {log}")
        else:
            problems, notes, stats = e2e.check(out / f"{name}.json", log)
            found, rows, skipped = check_bound(out / f"{name}.json", log, cmd,
                                               out / f"{name}.steps")
            problems += found
            extra.append(f"bound: {bound_summary(rows, skipped)}")
            if rc != 0:
                problems.insert(0, f"testbench exit code {rc} (see {log.with_suffix('.out')})")
        for text in notes:
            print(f"  note {name}: {text}")
        word, fails = e2e.verdict(name, problems, log.exists(), known)
        failed += fails
        xfailed += word == "XFAIL"
        e2e.verdict_line(word, name, known,
                         f"{scene.variant} build, {stats['frames']} frames, "
                         f"{stats['records']} records, max position error "
                         f"{stats['pos_err'] * 1000:.3f} mm, {seconds:.1f} s")
        for text in extra + problems[:e2e.MAX_PROBLEMS]:
            print(f"  {text}")
    print(f"test-ends: {len(made) - failed - xfailed} passed, {failed} failed, "
          f"{xfailed} known failures")
    return 1 if failed else 0


def main(argv):
    ap = argparse.ArgumentParser(description="Scenarios of the parameter ends, and the "
                                             "completion bound of the Bounds section.")
    sub = ap.add_subparsers(dest="mode", required=True)
    ends = sub.add_parser("ends", help="run the scenarios of the min, mixed and odd builds")
    ends.add_argument("--build", default="build/ends")
    ends.add_argument("--jobs", type=int, default=2)
    ends.add_argument("--max-cycles", type=int, default=3_000_000)
    ends.add_argument("--default-bin", default=None, help="testbench binary of the default build")
    ends.add_argument("--self-test", action="store_true",
                      help="only check logs made from the float32 shadow of the model")
    ends.add_argument("names", nargs="*")
    bound = sub.add_parser("bound", help="check the completion latency of existing logs")
    bound.add_argument("--dir", required=True, help="folder of .json, .cmd and .log files")
    bound.add_argument("--out", default="build/ends/bound", help="folder of the self-test logs")
    bound.add_argument("names", nargs="*")
    args = ap.parse_args(argv)
    return run_ends(args) if args.mode == "ends" else run_bound(args)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
