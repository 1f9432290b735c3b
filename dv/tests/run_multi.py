import argparse
import copy
import json
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import run_e2e as e2e  # noqa: E402
import run_ends as ends  # noqa: E402
import scenarios_assoc as sa  # noqa: E402
import scenarios_multi as sm  # noqa: E402
import scenarios_perf as sp  # noqa: E402
import scenarios_rescan as rs  # noqa: E402
import scenarios_review as sr  # noqa: E402

sys.path.insert(0, str(HERE.parent / "perf"))
import step_report  # noqa: E402

sm.GROUPS.update(sr.GROUPS)
sm.GROUPS.update(sa.GROUPS)
sm.GROUPS["perf"].update(sp.SCENES)
sm.GROUPS["assoc"].update(rs.SCENES)

LATENCY_FACTOR = 4
LATENCY_SLACK = 2000


# LOG
def parse_log(path):
    log = dict(compl={}, pushes={}, cyc=[], counters=[], mem={}, fails=[], passed=False)
    for line in Path(path).read_text().splitlines():
        tok = line.split()
        if not tok:
            continue
        if tok[0] == "COMPL" and len(tok) == 9:
            log["compl"].setdefault(int(tok[1]), []).append(
                (int(tok[2]), [int(x, 0) for x in tok[3:9]]))
        elif tok[0] == "PUSH" and len(tok) == 4 and tok[3] == "0":
            log["pushes"].setdefault(int(tok[1]), []).append(int(tok[2]))
        elif tok[0] == "CYC" and len(tok) == 6:
            log["cyc"].append([int(x) for x in tok[1:]])
        elif tok[0] == "COUNTERS" and len(tok) == 5:
            log["counters"].append([int(x) for x in tok[1:]])
        elif tok[0] == "MEM" and len(tok) == 3:
            log["mem"][int(tok[1], 0)] = int(tok[2], 0)
        elif tok[0] == "FAIL":
            log["fails"].append(line)
        elif line.strip() == "PASS":
            log["passed"] = True
    return log


def load_memory(exp):
    mem = om.Memory()
    for line in Path(exp["mem"]).read_text().splitlines():
        addr, value = line.split()
        mem.write64(int(addr, 16), int(value, 16))
    for lo, hi, rd, wr in exp["errors"]:
        mem.add_error(lo, hi, "rw" if rd and wr else ("rd" if rd else "wr"))
    return mem


# ONE FRAME
def aborted_problems(ev, got, where):
    problems = []
    f = e2e.compl_fields(got)
    if f["status"] != om.STATUS_ABORTED:
        problems.append(f"{where}: status {f['status']}, expected ABORTED")
    if not f["valid"] or f["flags"] or got[2] or got[3] or got[4]:
        problems.append(f"{where}: ABORTED entry with fields set: "
                        + " ".join(f"{w:#x}" for w in got[1:5]))
    # The specification names TAG 0 only for a descriptor that could not be
    # read, so a prefetched descriptor may report its own tag.
    if got[0] not in (0, ev["tag"]):
        problems.append(f"{where}: ABORTED TAG {got[0]:#x}, neither 0 nor {ev['tag']:#x}")
    return problems


def model_frame(cfg, ev, state, mem, got, logmem, where, stats, notes):
    """Compare a completed frame with the model, following the block
    through a close decision as run_e2e does. Updates state."""
    part = om.Partition(*ev["part"])
    before = copy.deepcopy(state)
    res = om.run_frame(cfg, part, state, ev["addr"], ev["params"], mem,
                       budget_limit=ev["budget_limit"])
    for text in res.ambiguous:
        notes.append(f"{where}: close decision: {text}")
    found = e2e.compare_frame(res, got, logmem, where, stats)
    if found and res.ambiguous:
        force = e2e.block_association(before, res, logmem)
        model = {s: p.index for s, p in res.matches.items()}
        changed = set(force.items()) ^ set(model.items())
        if changed and all(e2e.close_pair(res, s, i) for s, i in changed):
            trial = copy.deepcopy(before)
            res2 = om.run_frame(cfg, part, trial, ev["addr"], ev["params"], mem, force=force,
                                budget_limit=ev["budget_limit"])
            if not e2e.compare_frame(res2, got, logmem, where, stats):
                notes.append(f"{where}: followed the block's association {force}")
                state.tracks, state.next_id = trial.tracks, trial.next_id
                found = []
    if res.status == om.STATUS_BUDGET:
        budget = ev["budget"]
        if not budget < got[5] <= budget + sm.STEP_MAX:
            found.append(f"{where}: BUDGET charge {got[5]} outside ({budget}, "
                         f"{budget + sm.STEP_MAX}]")
    return found


def check(expect_path, log_path):
    """Problems, notes, statistics and the frame table of one scene."""
    exp = json.loads(Path(expect_path).read_text())
    log = parse_log(log_path)
    problems = []
    notes = []
    stats = dict(records=0, frames=0, aborted=0, lost=0, pos_err=0.0, cov_err=0.0)
    if not log["passed"]:
        problems.append("testbench did not print PASS")
    problems += [f"testbench: {line}" for line in log["fails"]]
    mem = load_memory(exp)
    c_cfg = exp["cfg"]
    cfg = om.Config(clients=c_cfg["clients"], tracks=c_cfg["tracks"],
                    detections=c_cfg["detections"], addr_width=c_cfg["addr_width"])
    table = {}
    for c_text, events in exp["clients"].items():
        c = int(c_text)
        got_all = log["compl"].get(c, [])
        pushes = log["pushes"].get(c, [])
        state = om.ClientTracks()
        aborted = set()
        rows = []
        i = k = 0
        for ev in events:
            if ev["kind"] == "clear":
                e2e.clear_tracks(state, ev)
                continue
            where = f"client {c} frame {i}"
            push = pushes[i] if i < len(pushes) else None
            i += 1
            if ev["fate"] == sm.LOST:
                stats["lost"] += 1
                continue
            if k >= len(got_all):
                problems.append(f"{where}: no completion in the log")
                k += 1
                continue
            cycle, got = got_all[k]
            k += 1
            rows.append(dict(push=push, compl=cycle, words=got, addr=ev["addr"], tag=ev["tag"]))
            status = got[1] & 0xF
            if ev["fate"] == sm.ABORT or (ev["fate"] == sm.MAYBE and
                                          (ev["group"] in aborted or status == om.STATUS_ABORTED)):
                aborted.add(ev["group"])
                problems += aborted_problems(ev, got, where)
                stats["aborted"] += 1
                continue
            problems += model_frame(cfg, ev, state, mem, got, log["mem"], where, stats, notes)
            stats["frames"] += 1
        if len(got_all) > k:
            problems.append(f"client {c}: {len(got_all) - k} completions more than pushed")
        if push is None and rows:
            problems.append(f"client {c}: fewer PUSH lines than frames")
        table[c] = rows
    for c in log["compl"]:
        if str(c) not in exp["clients"]:
            problems.append(f"client {c}: completions without pushes")
    return dict(problems=problems, notes=notes, stats=stats, table=table, log=log, exp=exp)


# PAIRS, FAIR SHARE AND FRAME TIME
def victim_records(result, c):
    """Output words of every completed frame of a client, by frame."""
    exp, logmem = result["exp"], result["log"]["mem"]
    out = []
    for row in result["table"].get(c, []):
        words = row["words"]
        desc = [0] * 16
        if row["addr"] % om.DESC_BYTES == 0:
            mem = load_memory(exp) if "memory" not in result else result["memory"]
            result["memory"] = mem
            desc = om.read_descriptor(mem, row["addr"])
        out_addr = desc[6] | (desc[7] << 32)
        count = min(words[2] & 0xFFFF, desc[5]) if (words[1] & 0xF) == om.STATUS_OK else 0
        out.append([logmem.get(out_addr + 8 * b) for b in range(count * om.RECORD_BYTES // 8)])
    return out


def check_pair(alone, crowd):
    """The victim beside flooders must see exactly what it saw alone, and
    in bounded time."""
    c = alone["exp"]["meta"]["victim"]
    problems = []
    rows_a, rows_c = alone["table"].get(c, []), crowd["table"].get(c, [])
    if len(rows_a) != len(rows_c):
        problems.append(f"victim: {len(rows_c)} completions beside flooders, {len(rows_a)} alone")
    worst = 0.0
    lines = []
    for k, (ra, rc) in enumerate(zip(rows_a, rows_c)):
        if ra["words"] != rc["words"]:
            crowd_words = " ".join(f"{w:#x}" for w in rc["words"])
            alone_words = " ".join(f"{w:#x}" for w in ra["words"])
            problems.append(f"victim frame {k}: completion {crowd_words} beside flooders, "
                            f"alone {alone_words}")
        if None in (ra["push"], rc["push"]):
            problems.append(f"victim frame {k}: no PUSH line")
            continue
        la, lc = ra["compl"] - ra["push"], rc["compl"] - rc["push"]
        bound = LATENCY_FACTOR * la + LATENCY_SLACK
        worst = max(worst, lc / bound)
        lines.append(f"frame {k}: {la} cycles alone, {lc} beside flooders (bound {bound})")
        if lc > bound:
            problems.append(f"victim frame {k}: latency {lc} cycles beside flooders, "
                            f"bound {bound} (alone {la})")
    rec_a, rec_c = victim_records(alone, c), victim_records(crowd, c)
    for k, (a, b) in enumerate(zip(rec_a, rec_c)):
        if a != b:
            diff = sum(1 for x, y in zip(a, b) if x != y) + abs(len(a) - len(b))
            problems.append(f"victim frame {k}: {diff} output words differ from the standalone run")
    return problems, lines, worst


def check_alone(alone, crowd, c):
    """A client beside the others must complete every frame exactly as it
    did alone, charge included. A frame ABORTED in both runs is left out,
    because its charge depends on where the soft reset fell."""
    problems = []
    rows_a, rows_c = alone["table"].get(c, []), crowd["table"].get(c, [])
    if not rows_a or len(rows_a) != len(rows_c):
        problems.append(f"client {c}: {len(rows_c)} completions beside the others, "
                        f"{len(rows_a)} alone")
    rec_a, rec_c = victim_records(alone, c), victim_records(crowd, c)
    same = 0
    for k, (ra, rc) in enumerate(zip(rows_a, rows_c)):
        status = (ra["words"][1] & 0xF, rc["words"][1] & 0xF)
        if status == (om.STATUS_ABORTED, om.STATUS_ABORTED):
            continue
        if ra["words"] != rc["words"]:
            crowd_words = " ".join(f"{w:#x}" for w in rc["words"])
            alone_words = " ".join(f"{w:#x}" for w in ra["words"])
            problems.append(f"client {c} frame {k}: completion {crowd_words} beside the "
                            f"others, alone {alone_words}")
        elif rec_a[k] != rec_c[k]:
            diff = sum(1 for x, y in zip(rec_a[k], rec_c[k]) if x != y)
            diff += abs(len(rec_a[k]) - len(rec_c[k]))
            problems.append(f"client {c} frame {k}: {diff} output words differ from the "
                            f"run alone")
        else:
            same += 1
    return problems, same


def reset_overlap(log_path, steps_path, c):
    """ASSOC steps of other clients between the end of the reset client's
    last step and its ABORTED completion, where its tracks are cleared."""
    reset = aborted = None
    for line in Path(log_path).read_text().splitlines():
        tok = line.split()
        if tok[:2] == ["SOFT_RESET", str(c)] and reset is None:
            reset = int(tok[2])
        elif (tok[:2] == ["COMPL", str(c)] and reset is not None and aborted is None
              and int(tok[4], 0) & 0xF == om.STATUS_ABORTED):
            aborted = int(tok[2])
    if reset is None or aborted is None:
        return ["no SOFT_RESET line or no ABORTED completion of the reset client"], []
    steps = step_report.parse(steps_path)
    own = [st for st in steps if st["client"] == c and st["start"] <= aborted]
    if not own:
        return ["the reset client ran no step"], []
    last = own[-1]
    others = [st for st in steps if st["client"] != c and st["kind"] == "StepAssoc"
              and st["end"] >= last["end"] and st["start"] <= aborted]
    lines = [f"soft reset of client {c} at cycle {reset}, its last step ({last['kind']}) "
             f"ended at {last['end']}, ABORTED at {aborted}; {len(others)} ASSOC steps of "
             f"clients {sorted({st['client'] for st in others})} ran in between"]
    problems = []
    if not others:
        problems.append("no ASSOC step of another client ran while the reset client ended")
    return problems, lines


def check_fairshare(result):
    meta = result["exp"]["meta"]
    log = result["log"]
    weights = meta["weights"]
    total_w = sum(weights)
    samples = log["cyc"]
    problems = []
    if len(samples) < 2:
        return ["no CYC samples in the log"], []
    # Every client is backlogged from its first push to its last completion
    start = max(min(log["pushes"].get(c, [0])) for c in range(len(weights)))
    stop = min(max(cy for cy, _ in log["compl"].get(c, [(0, None)])) for c in range(len(weights)))
    inside = [s for s in samples if start <= s[0] <= stop]

    # A window that starts before a client's first completion holds part of
    # its first frame, whose LOAD no earlier frame can hide. Those windows are
    # reported apart from the later ones.
    first_done = [min(cy for cy, _ in log["compl"].get(c, [(stop, None)]))
                  for c in range(len(weights))]
    early = [0.0] * len(weights)
    early_at = [start] * len(weights)
    worst = [0.0] * len(weights)
    worst_at = [start] * len(weights)
    windows = 0
    j = 0
    for first in inside:
        while j < len(inside) and inside[j][0] - first[0] < meta["window"]:
            j += 1
        if j >= len(inside):
            break
        last = inside[j]
        used = [(last[1 + c] - first[1 + c]) & 0xFFFFFFFF for c in range(len(weights))]
        total = sum(used)
        windows += 1
        if total == 0:
            problems.append(f"window at cycle {first[0]}: no engine cycles")
            continue
        for c, w in enumerate(weights):
            dev = 100.0 * used[c] / total - 100.0 * w / total_w
            if first[0] < first_done[c]:
                if abs(dev) > abs(early[c]):
                    early[c] = dev
                    early_at[c] = first[0]
            elif abs(dev) > abs(worst[c]):
                worst[c] = dev
                worst_at[c] = first[0]
    lines = [f"backlogged from cycle {start} to {stop}, {windows} windows of "
             f"{meta['window']} cycles"]
    for c, w in enumerate(weights):
        lines.append(f"client {c}: weight share {100.0 * w / total_w:.1f} %, worst deviation "
                     f"{early[c]:+.2f} points in windows from before its first completion "
                     f"at cycle {first_done[c]}, {worst[c]:+.2f} points after")
        if abs(early[c]) > meta["tolerance"]:
            problems.append(f"client {c} first frame: share deviates by {early[c]:+.2f} points "
                            f"in the window from cycle {early_at[c]}, before its first "
                            f"completion at cycle {first_done[c]}")
        if abs(worst[c]) > meta["tolerance"]:
            problems.append(f"client {c}: share deviates by {worst[c]:+.2f} points "
                            f"in the window from cycle {worst_at[c]}")
    if windows == 0:
        problems.append("no complete window while every client was backlogged")
    return problems, lines


def frame_steps(path, push, compl):
    """Figures of the steps that started between a push and its completion."""
    steps = [st for st in step_report.parse(path) if push <= st["start"] <= compl]
    if not steps or steps[0]["kind"] != "StepSetup":
        raise ValueError(f"{path}: the measured frame does not start with SETUP")
    busy = sum(st["cycles"] for st in steps)
    span = steps[-1]["end"] - steps[0]["start"]
    largest = {}
    for st in steps:
        name = step_report.key(st)
        largest[name] = max(largest.get(name, 0), st["cycles"])
    changes = sum(after["start"] - st["end"] for st, after in zip(steps, steps[1:])
                  if after["kind"] != st["kind"])
    return dict(head=steps[0]["start"] - push, busy=busy, gaps=span - busy, changes=changes,
                tail=compl - steps[-1]["end"], largest=largest, steps=len(steps))


def check_perf(result, steplog=None):
    meta = result["exp"]["meta"]
    rows = result["table"].get(meta["client"], [])
    row = next((r for r in rows if r["tag"] == meta["measured_tag"]), None)
    if row is None or row["push"] is None:
        return ["measured frame has no PUSH or COMPL line"], []
    cycles = row["compl"] - row["push"]
    lines = [f"frame time {cycles} cycles (limit {meta['limit']}), charge {row['words'][5]}, "
             f"at most {meta['max_window_dets']} detections in a window"]
    problems = []
    if steplog is not None:
        try:
            fig = frame_steps(steplog, row["push"], row["compl"])
        except (OSError, ValueError) as err:
            problems.append(f"step log: {err}")
        else:
            lines.append(f"push to SETUP {fig['head']}, {fig['steps']} steps of {fig['busy']} "
                         f"cycles, {fig['gaps']} cycles between steps ({fig['changes']} at "
                         f"kind changes), last step to completion {fig['tail']}")
            lines.append("largest steps: " + ", ".join(
                f"{name} {value}" for name, value in sorted(fig["largest"].items())))
    if "proposals" in meta:
        lines.append(f"{meta['tracks']} tracks, {meta['pairs']} passing pairs, "
                     f"{meta['proposals']} proposals, {meta['rescans']} rescans, "
                     f"{meta['hits']} hits, {meta['births']} births, {meta['dropped']} dropped")
    for cnt in result["log"]["counters"][:2 * len(result["table"])]:
        if cnt[0] != meta["client"]:
            continue
        lines.append(f"counters client {cnt[0]}: ENGINE_CYCLES {cnt[1]} FRAMES {cnt[2]} "
                     f"REFUSED {cnt[3]}")
    if cycles > meta["limit"]:
        problems.append(f"frame time {cycles} over {meta['limit']}")
    return problems, lines


def run_sim_steps(binary, cmd, log, max_cycles):
    out = log.with_suffix(".out")
    with open(out, "w") as fh:
        t0 = time.time()
        proc = subprocess.run([str(binary), f"+CMD={cmd}", f"+LOG={log}",
                               f"+STEPLOG={log.with_suffix('.steps')}",
                               f"+MAX_CYCLES={max_cycles}"], stdout=fh, stderr=subprocess.STDOUT)
    return proc.returncode, time.time() - t0


# SELF-TEST LOGS
def fake_fair_log(path, weights, skew):
    """CYC lines of an ideal (or skewed) scheduler for the share checker."""
    lines = []
    acc = [0] * len(weights)
    rate = [w + (skew if c == len(weights) - 1 else 0) for c, w in enumerate(weights)]
    for c in range(len(weights)):
        lines.append(f"PUSH {c} {100 + c} 0")
    for t in range(1000, 200_000, 500):
        for c in range(len(weights)):
            acc[c] += 500 * rate[c] // sum(rate)
        lines.append(f"CYC {t} " + " ".join(str(a) for a in acc))
    for c in range(len(weights)):
        lines.append(f"COMPL {c} 200000 " + " ".join(["0x0"] * 6))
    lines.append("PASS")
    Path(path).write_text("\n".join(lines) + "\n")


def self_test_fairshare(out):
    weights = list(sm.FAIR_WEIGHTS)
    meta = dict(weights=weights, window=sm.FAIR_WINDOW, tolerance=sm.FAIR_TOLERANCE)
    ok = True
    for skew, want_fail in ((0, False), (2, True)):
        path = out / f"fair_self_{skew}.log"
        fake_fair_log(path, weights, skew)
        problems, _ = check_fairshare(dict(exp=dict(meta=meta), log=parse_log(path)))
        if bool(problems) != want_fail:
            print(f"FAIL fair-share checker self-test with skew {skew}: {problems}")
            ok = False
    return ok


def mutate(src, dst, fn):
    lines = Path(src).read_text().splitlines()
    Path(dst).write_text("\n".join(fn(lines)) + "\n")


def first_index(lines, prefix):
    return next(i for i, line in enumerate(lines) if line.startswith(prefix))


def self_test_mutations(out, names):
    """Broken logs that the checkers must refuse."""
    ok = True

    def bump_word(lines, prefix, word):
        i = first_index(lines, prefix)
        tok = lines[i].split()
        tok[3 + word] = f"0x{int(tok[3 + word], 0) + 1:08x}"
        lines[i] = " ".join(tok)
        return lines

    def flip_mem(lines):
        i = first_index(lines, "MEM ")
        tok = lines[i].split()
        tok[2] = f"0x{int(tok[2], 0) ^ 1:016x}"
        lines[i] = " ".join(tok)
        return lines

    def abort_to_ok(lines):
        i = next(i for i, line in enumerate(lines)
                 if line.startswith("COMPL 1 ") and int(line.split()[4], 0) & 0xF == 1)
        tok = lines[i].split()
        tok[4] = f"0x{om.COMPL_VALID:08x}"
        lines[i] = " ".join(tok)
        return lines

    def extra_compl(lines):
        i = first_index(lines, "COMPL 0 ")
        return lines[:i + 1] + [lines[i]] + lines[i + 1:]

    cases = []
    if {"iso_equal"} <= set(names):
        cases += [("iso_equal_crowd", "COMPL5 of the victim",
                   lambda lines: bump_word(lines, "COMPL 0 ", 5)),
                  ("iso_equal_crowd", "a victim output bit", flip_mem)]
    if "dr8_soft_reset" in names:
        cases.append(("dr8_soft_reset", "an ABORTED frame reported OK", abort_to_ok))
    if "resets" in names:
        cases.append(("resets", "a completion for a frame lost to rst", extra_compl))
    if "assoc_four" in names:
        cases.append(("assoc_four_crowd", "COMPL5 of a client beside the others",
                      lambda lines: bump_word(lines, "COMPL 1 ", 5)))
    for name, what, fn in cases:
        log = out / f"{name}.log"
        bad = out / f"{name}.bad.log"
        mutate(log, bad, fn)
        problems = check(out / f"{name}.json", bad)["problems"]
        if name == "iso_equal_crowd":
            alone = check(out / "iso_equal_alone.json", out / "iso_equal_alone.log")
            problems += [p for p in check_pair(alone, check(out / f"{name}.json", bad))[0]
                         if "latency" not in p]
        if name == "assoc_four_crowd":
            alone = check(out / "assoc_four_alone1.json", out / "assoc_four_alone1.log")
            problems = check_alone(alone, check(out / f"{name}.json", bad), 1)[0]
        if problems:
            print(f"PASS self-test: {what} is caught ({problems[0]})")
        else:
            print(f"FAIL self-test: {what} is not caught")
            ok = False
    return ok


# SCENES IN WORKER PROCESSES
# Generating a scene and checking its log each run the model over every
# frame, which takes most of a frame-time run, so both use the job count.
def _build_one(job):
    group, name, out = job
    return sm.build(group, [name], out)


def build_scenes(group, names, out, jobs):
    if jobs <= 1 or len(names) <= 1:
        return sm.build(group, names, out)
    made = []
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        for part in pool.map(_build_one, [(group, name, out) for name in names]):
            made += part
    return made


def _check_one(job):
    name, out = job
    log = out / f"{name}.log"
    return name, (check(out / f"{name}.json", log) if log.exists() else None)


def check_scenes(names, out, jobs):
    if jobs <= 1 or len(names) <= 1:
        return dict(map(_check_one, [(name, out) for name in names]))
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        return dict(pool.map(_check_one, [(name, out) for name in names]))


# MAIN
def main(argv):
    ap = argparse.ArgumentParser(description="Run the multi-client scenarios against the model.")
    ap.add_argument("--group", default="test-multi", choices=sorted(sm.GROUPS))
    ap.add_argument("--build", default="build/multi")
    ap.add_argument("--bin", default=None)
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--max-cycles", type=int, default=3_000_000)
    ap.add_argument("--self-test", action="store_true",
                    help="check logs made from the float32 shadow of the model")
    ap.add_argument("--check-only", action="store_true")
    ap.add_argument("names", nargs="*")
    args = ap.parse_args(argv)

    table = sm.GROUPS[args.group]
    names = args.names or list(table)
    unknown = [n for n in names if n not in table]
    if unknown:
        print(f"FAIL unknown scenarios {unknown}")
        return 1
    build = Path(args.build)
    out = build / ("self" if args.self_test else args.group)
    made = build_scenes(args.group, names, out, args.jobs)
    timing = {name: (0, 0.0) for name, _, _ in made}

    if args.self_test:
        for name, _, scene in made:
            scene.shadow_log(out / f"{name}.log")
    elif not args.check_only:
        binary = Path(args.bin) if args.bin else build / "tb" / "obj" / "Vovf_tb_top"
        if not binary.exists():
            print(f"FAIL testbench binary {binary} is missing")
            return 1

        def job(item):
            name, cmd, scene = item
            (out / f"{name}.log").unlink(missing_ok=True)
            (out / f"{name}.steps").unlink(missing_ok=True)
            if scene.meta.get("kind") in ("perf", "crowd") or scene.meta.get("steps"):
                return name, run_sim_steps(binary, cmd, out / f"{name}.log", args.max_cycles)
            return name, e2e.run_sim(binary, cmd, out / f"{name}.log", args.max_cycles)
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            timing = dict(pool.map(job, made))

    failed = xfailed = 0
    checks = len(made)
    results = {}
    known = e2e.known_failures()
    checked = check_scenes([name for name, _, _ in made], out, args.jobs)
    for name, _, scene in made:
        log = out / f"{name}.log"
        rc, seconds = timing[name]
        if not log.exists():
            result = dict(problems=[f"no log {log}"], notes=[], stats=None, table={},
                          log=parse_log("/dev/null"), exp=dict(meta=scene.meta))
        else:
            result = checked[name]
        if rc != 0:
            result["problems"].insert(0, f"testbench exit code {rc} "
                                         f"(see {log.with_suffix('.out')})")
        extra = []
        kind = scene.meta.get("kind")
        if kind == "fairshare" and not args.self_test:
            found, extra = check_fairshare(result)
            result["problems"] += found
        elif kind == "perf" and not args.self_test:
            found, extra = check_perf(result, out / f"{name}.steps")
            result["problems"] += found
        elif kind == "crowd" and not args.self_test and log.exists():
            found, rows, skipped = ends.check_bound(out / f"{name}.json", log,
                                                    out / f"{name}.cmd", out / f"{name}.steps")
            if not rows:
                found.append("no frame checked against the completion bound")
            result["problems"] += found
            extra = [f"bound: {ends.bound_summary(rows, skipped)}"]
            if scene.meta["role"] == "crowd":
                found, more = reset_overlap(log, out / f"{name}.steps", scene.meta["reset"])
                result["problems"] += found
                extra += more
        scene_check = getattr(scene, "extra_check", None)
        if scene_check is not None and not args.self_test:
            found, more = scene_check(result)
            result["problems"] += found
            extra += more
        results[name] = result
        fails, word = report(name, result, seconds, extra, scene.notes, known, log.exists())
        failed += fails
        xfailed += word == "XFAIL"

    for name, _, scene in made:
        meta = scene.meta
        if meta.get("kind") != "isolation" or meta["role"] != "crowd":
            continue
        alone = results.get(f"{meta['pair']}_alone")
        if alone is None:
            continue
        checks += 1
        problems, lines, worst = check_pair(alone, results[name])
        if args.self_test:
            problems = [p for p in problems if "latency" not in p]
        word, fails = e2e.verdict(meta["pair"], problems, True, known)
        failed += fails
        xfailed += word == "XFAIL"
        e2e.verdict_line(word, meta["pair"], known,
                         f"isolation: worst latency {worst:.2f} of its bound")
        for text in lines:
            print(f"  {text}")
        for text in problems[:e2e.MAX_PROBLEMS]:
            print(f"  {text}")

    for name, _, scene in made:
        meta = scene.meta
        if meta.get("kind") != "crowd" or meta["role"] != "crowd":
            continue
        checks += 1
        problems, same = [], 0
        for c in meta["clients"]:
            alone = results.get(f"{meta['pair']}_alone{c}")
            if alone is None:
                problems.append(f"client {c}: no run alone")
                continue
            found, equal = check_alone(alone, results[name], c)
            problems += found
            same += equal
        word, fails = e2e.verdict(meta["pair"], problems, True, known)
        failed += fails
        xfailed += word == "XFAIL"
        e2e.verdict_line(word, meta["pair"], known,
                         f"{same} frames of {len(meta['clients'])} clients equal to their "
                         f"runs alone")
        for text in problems[:e2e.MAX_PROBLEMS]:
            print(f"  {text}")

    if args.self_test:
        checks += 2
        failed += not self_test_fairshare(out)
        failed += not self_test_mutations(out, names)
    else:
        perf = [name for name, _, scene in made if scene.meta.get("kind") == "perf"]
        if perf:
            print(f"steps of the {args.group} scenes:")
            checks += 1
            failed += step_report.main(["--prefix", f"{args.group}_steps"] +
                                       [str(out / f"{name}.steps") for name in perf]) != 0
    label = "self-test" if args.self_test else args.group
    print(f"{label}: {checks - failed - xfailed} passed, {failed} failed, "
          f"{xfailed} known failures")
    return 1 if failed else 0


def report(name, result, seconds, extra, gen_notes, known, ran):
    problems = result["problems"]
    stats = result["stats"] or dict(records=0, frames=0, aborted=0, lost=0, pos_err=0, cov_err=0)
    for text in gen_notes:
        print(f"  note {name}: {text}")
    for text in result["notes"]:
        print(f"  note {name}: {text}")
    word, fails = e2e.verdict(name, problems, ran, known)
    e2e.verdict_line(word, name, known,
                     f"{stats['frames']} frames, {stats['aborted']} aborted, "
                     f"{stats['lost']} lost to rst, {stats['records']} records, "
                     f"max position error {stats['pos_err'] * 1000:.3f} mm, {seconds:.1f} s")
    for text in extra:
        print(f"  {text}")
    for text in problems[:e2e.MAX_PROBLEMS]:
        print(f"  {text}")
    if len(problems) > e2e.MAX_PROBLEMS:
        print(f"  ... {len(problems) - e2e.MAX_PROBLEMS} more")
    return fails, word


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
