import argparse
import copy
import json
import math
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from typing import NamedTuple

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import scenarios  # noqa: E402

# TOLERANCES
# Positions follow the accuracy target. The other fields get bounds wide
# against binary32 rounding (the float32 estimate of the generators stays
# below 0.1 mm) and narrow against a wrong term.
POS_TOL = 0.01            # m
VEL_TOL = 0.02            # m/s
ACC_TOL = 0.05            # m/s^2
DIST_ABS = 0.02
DIST_REL = 2e-3
COV_REL = 2e-3            # of sqrt(Pii Pjj)
COV_ABS = 1e-6
MAX_PROBLEMS = 25

STATE_NAMES = ("px", "vx", "ax", "py", "vy", "ay")
STATE_TOL = (POS_TOL, VEL_TOL, ACC_TOL, POS_TOL, VEL_TOL, ACC_TOL)
COV_INDEX = [(i, j) for i in range(6) for j in range(i, 6)]


# LOG
def parse_log(path):
    log = dict(compl={}, mem={}, fails=[], passed=False)
    for line in Path(path).read_text().splitlines():
        tok = line.split()
        if not tok:
            continue
        if tok[0] == "COMPL" and len(tok) == 9:
            log["compl"].setdefault(int(tok[1]), []).append([int(x, 0) for x in tok[3:9]])
        elif tok[0] == "MEM" and len(tok) == 3:
            log["mem"][int(tok[1], 0)] = int(tok[2], 0)
        elif tok[0] == "FAIL":
            log["fails"].append(line)
        elif line.strip() == "PASS":
            log["passed"] = True
    return log


def block_record(mem, addr):
    words = []
    for b in range(om.RECORD_BYTES // 8):
        value = mem.get(addr + 8 * b)
        if value is None:
            return None
        words += [value & 0xFFFFFFFF, value >> 32]
    return words


# COMPARISON
def compl_fields(words):
    return dict(tag=words[0], status=words[1] & 0xF, flags=(words[1] >> 8) & 0x7,
                valid=words[1] >> 31, records=words[2] & 0xFFFF, rejected=words[2] >> 16,
                births=words[3] & 0xFFFF, dropped=words[3] >> 16,
                npd=words[4] & 0xFFFF, below=words[4] >> 16)


def compare_frame(res, got, mem, where, stats):
    """Problems of one frame; an empty list when it matches."""
    problems = []
    want = res.compl_words()
    wf, gf = compl_fields(want + [0]), compl_fields(got)
    for name in wf:
        if wf[name] != gf[name]:
            problems.append(f"{where}: completion {name} {gf[name]:#x}, model {wf[name]:#x}")
    charge = got[5]
    if res.status in (om.STATUS_OK, om.STATUS_BUDGET) and charge == 0:
        problems.append(f"{where}: COMPL5 is zero for a frame that ran steps")
    if res.status in (om.STATUS_DESC_ERROR, om.STATUS_PARAM_ERROR) and charge != 0:
        problems.append(f"{where}: COMPL5 {charge} for a frame that ended before SETUP")
    # The memory refused the records of a frame with a write error
    if res.status != om.STATUS_OK or res.flags & om.FLAG_OUT_WRITE_ERROR:
        return problems

    shown = min(len(res.records), res.out_cap)
    for n in range(shown):
        addr = res.out_addr + om.RECORD_BYTES * n
        rec = block_record(mem, addr)
        if rec is None:
            problems.append(f"{where}: record {n} at {addr:#x} was not dumped")
            continue
        problems += compare_record(res.records[n], res.record_values[n], rec,
                                   f"{where} record {n}", stats)
        stats["records"] += 1
    addr = res.out_addr + om.RECORD_BYTES * shown
    rec = block_record(mem, addr)
    canary = [w for b in range(16) for w in
              ((scenarios.CANARY | (shown << 8) | b) & 0xFFFFFFFF,
               (scenarios.CANARY | (shown << 8) | b) >> 32)]
    if rec != canary:
        problems.append(f"{where}: memory after the last record (at {addr:#x}) was written")
    return problems


def compare_record(want, values, got, where, stats):
    problems = []
    for w, name in ((0, "ID"), (1, "STATUS"), (2, "DET"), (31, "RESERVED")):
        if got[w] != want[w]:
            problems.append(f"{where}: {name} {got[w]:#x}, model {want[w]:#x}")
    floats = [om.f32(b) for b in got[3:31]]
    if not all(math.isfinite(v) for v in floats):
        problems.append(f"{where}: a field is not finite")
        return problems
    dist = floats[0]
    if values[0] == 0.0:
        if got[3] != 0:
            problems.append(f"{where}: DIST {dist}, model 0")
    elif abs(dist - values[0]) > DIST_ABS + DIST_REL * values[0]:
        problems.append(f"{where}: DIST {dist:.6g}, model {values[0]:.6g}")
    for i in range(6):
        err = abs(floats[1 + i] - values[1 + i])
        if i in (0, 3):
            stats["pos_err"] = max(stats["pos_err"], err)
        if err > STATE_TOL[i]:
            problems.append(f"{where}: {STATE_NAMES[i]} {floats[1 + i]:.6f}, "
                            f"model {values[1 + i]:.6f}")
    P_model = om.from_upper(values[7:28])
    P_block = om.from_upper(floats[7:28])
    for t, (i, j) in enumerate(COV_INDEX):
        scale = math.sqrt(abs(P_model[i, i] * P_model[j, j]))
        err = abs(P_block[i, j] - P_model[i, j])
        stats["cov_err"] = max(stats["cov_err"], err / (scale + COV_ABS))
        if err > COV_REL * scale + COV_ABS:
            problems.append(f"{where}: P{i}{j} {P_block[i, j]:.6g}, model {P_model[i, j]:.6g}")
    # A birth with zero P0 terms carries a singular covariance by definition
    if positive_definite(P_model) and not positive_definite(P_block):
        problems.append(f"{where}: covariance is not positive definite")
    return problems


def positive_definite(P):
    try:
        np.linalg.cholesky(P)
    except np.linalg.LinAlgError:
        return False
    return True


# FOLLOWING THE BLOCK THROUGH A CLOSE DECISION
def close_pair(res, slot, index):
    """True when the pair lies inside the gate band or has a rival inside
    the tie band, so binary32 may decide it either way."""
    d2 = {(p.slot, p.index): p.d2 for p in res.tested}
    if (slot, index) not in d2:
        return False
    value = d2[(slot, index)]
    if abs(value - res.gamma) <= om.GATE_BAND * res.gamma:
        return True
    for (s, i), other in d2.items():
        if (s == slot) != (i == index) and value != other:
            if abs(value - other) <= om.TIE_BAND * max(value, other):
                return True
    return False


def block_association(before, res, mem):
    """slot -> list index as the block's records show them."""
    slot_of = {trk.ident: slot for slot, trk in before.tracks.items()}
    force = {}
    for n in range(min(len(res.records), res.out_cap)):
        rec = block_record(mem, res.out_addr + om.RECORD_BYTES * n)
        if rec is None:
            continue
        if rec[0] in slot_of and rec[2] != om.NO_DETECTION and rec[3] != 0:
            force[slot_of[rec[0]]] = rec[2]
    return force


def clear_tracks(state, ev):
    """A commit keeps the ID counter; every other clear restarts it."""
    if ev.get("reason") == "commit":
        state.tracks = {}
    else:
        state.clear()


# ONE SCENARIO
def check(expect_path, log_path):
    exp = json.loads(Path(expect_path).read_text())
    log = parse_log(log_path)
    problems = []
    notes = []
    stats = dict(records=0, frames=0, pos_err=0.0, cov_err=0.0)
    if not log["passed"]:
        problems.append("testbench did not print PASS")
    problems += [f"testbench: {line}" for line in log["fails"]]

    mem = om.Memory()
    for line in Path(exp["mem"]).read_text().splitlines():
        addr, value = line.split()
        mem.write64(int(addr, 16), int(value, 16))
    for lo, hi, rd, wr in exp["errors"]:
        mem.add_error(lo, hi, "rw" if rd and wr else ("rd" if rd else "wr"))
    c_cfg = exp["cfg"]
    cfg = om.Config(clients=c_cfg["clients"], tracks=c_cfg["tracks"],
                    detections=c_cfg["detections"], addr_width=c_cfg["addr_width"])

    for c_text, events in exp["clients"].items():
        c = int(c_text)
        got_all = log["compl"].get(c, [])
        state = om.ClientTracks()
        k = 0
        for ev in events:
            if ev["kind"] == "clear":
                clear_tracks(state, ev)
                continue
            part = om.Partition(*ev["part"])
            before = copy.deepcopy(state)
            res = om.run_frame(cfg, part, state, ev["addr"], ev["params"], mem, budget_limit=1)
            where = f"client {c} frame {k}"
            for text in res.ambiguous:
                notes.append(f"{where}: close decision: {text}")
            if k >= len(got_all):
                problems.append(f"{where}: no completion in the log")
                k += 1
                continue
            found = compare_frame(res, got_all[k], log["mem"], where, stats)
            if found and res.ambiguous:
                force = block_association(before, res, log["mem"])
                model = {s: p.index for s, p in res.matches.items()}
                changed = set(force.items()) ^ set(model.items())
                if changed and all(close_pair(res, s, i) for s, i in changed):
                    state = copy.deepcopy(before)
                    res2 = om.run_frame(cfg, part, state, ev["addr"], ev["params"], mem,
                                        force=force, budget_limit=1)
                    found2 = compare_frame(res2, got_all[k], log["mem"], where, stats)
                    if not found2:
                        notes.append(f"{where}: followed the block's association {force}")
                        found = []
                    else:
                        state = copy.deepcopy(before)
                        om.run_frame(cfg, part, state, ev["addr"], ev["params"], mem,
                                     budget_limit=1)
            problems += found
            stats["frames"] += 1
            k += 1
        if len(got_all) > k:
            problems.append(f"client {c}: {len(got_all) - k} completions more than pushed")
    for c in log["compl"]:
        if str(c) not in exp["clients"]:
            problems.append(f"client {c}: completions without pushes")
    return problems, notes, stats


# KNOWN FAILURES
KNOWN_FAILURES = HERE / "known_failures.txt"


class KnownFailure(NamedTuple):
    check: str
    reason: str

    # Printed as its reason by the runners that show an entry
    def __str__(self):
        return self.reason


def problem_check(text):
    """The check a problem belongs to, which is its text before the first colon."""
    return text.split(": ", 1)[0]


def known_failures(path=KNOWN_FAILURES):
    """Test name to its expected failure. Each line names the test, then the
    one check expected to fail in brackets, then the reason."""
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, _, rest = line.partition(" ")
        rest = rest.strip()
        check, bracket, reason = rest[1:].partition("]")
        if not rest.startswith("[") or not bracket or not check.strip():
            raise ValueError(f"{path}: {name} names no expected check in brackets")
        known[name] = KnownFailure(check.strip(), reason.strip() or "no reason given")
    return known


def verdict(name, problems, ran, known):
    """Verdict word of a test and whether it fails the target. A listed
    test whose problems all belong to its expected check is XFAIL, and one
    that passes is XPASS; neither fails the target. Any other problem of a
    listed test fails it, and so does a listed test that could not run."""
    if name not in known:
        return ("FAIL", True) if problems else ("PASS", False)
    if not problems:
        return "XPASS", False
    if not ran:
        return "FAIL", True
    if all(problem_check(text) == known[name].check for text in problems):
        return "XFAIL", False
    return "FAIL", True


def verdict_line(word, name, known, text):
    """The result line, preceded by the reason of an expected failure."""
    if word == "XFAIL":
        print(f"XFAIL {name}: {known[name].reason}")
        print(f"  {text}")
    elif word == "FAIL" and name in known:
        print(f"FAIL {name}: {text}")
        print(f"  only {known[name].check} is expected to fail")
    else:
        print(f"{word} {name}: {text}")


def run_sim(binary, cmd, log, max_cycles):
    out = log.with_suffix(".out")
    with open(out, "w") as fh:
        t0 = time.time()
        proc = subprocess.run([str(binary), f"+CMD={cmd}", f"+LOG={log}",
                               f"+MAX_CYCLES={max_cycles}"], stdout=fh, stderr=subprocess.STDOUT)
    return proc.returncode, time.time() - t0


def main(argv):
    ap = argparse.ArgumentParser(description="Run the top-level scenarios and compare them with the model.")
    ap.add_argument("--build", default="build/e2e")
    ap.add_argument("--bin", default=None, help="testbench binary")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--max-cycles", type=int, default=3_000_000)
    ap.add_argument("--check-only", action="store_true",
                    help="compare existing logs without simulating")
    ap.add_argument("--self-test", action="store_true",
                    help="check logs made from the float32 shadow of the model")
    ap.add_argument("names", nargs="*")
    args = ap.parse_args(argv)

    build = Path(args.build)
    out = build / ("self" if args.self_test else "scenarios")
    binary = Path(args.bin) if args.bin else build / "tb" / "obj" / "Vovf_tb_top"
    names = args.names or list(scenarios.SCENARIOS)
    unknown = [n for n in names if n not in scenarios.SCENARIOS]
    if unknown:
        print(f"FAIL unknown scenarios {unknown}")
        return 1
    made = scenarios.build(names, out)

    if args.self_test:
        for name, _, scene in made:
            scene.shadow_log(out / f"{name}.log")
        args.check_only = True

    if not args.check_only:
        if not binary.exists():
            print(f"FAIL testbench binary {binary} is missing")
            return 1

        def job(item):
            name, cmd, _ = item
            (out / f"{name}.log").unlink(missing_ok=True)
            return name, run_sim(binary, cmd, out / f"{name}.log", args.max_cycles)
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            timing = dict(pool.map(job, made))
    else:
        timing = {name: (0, 0.0) for name, _, _ in made}

    failed = xfailed = 0
    known = known_failures()
    for name, cmd, _ in made:
        log = out / f"{name}.log"
        rc, seconds = timing[name]
        if not log.exists():
            problems, notes, stats = [f"no log {log}"], [], dict(records=0, frames=0,
                                                                  pos_err=0, cov_err=0)
        else:
            problems, notes, stats = check(out / f"{name}.json", log)
        if rc != 0:
            problems.insert(0, f"testbench exit code {rc} (see {log.with_suffix('.out')})")
        for text in notes:
            print(f"  note {name}: {text}")
        word, fails = verdict(name, problems, log.exists(), known)
        failed += fails
        xfailed += word == "XFAIL"
        verdict_line(word, name, known,
                     f"{stats['frames']} frames, {stats['records']} records, "
                     f"max position error {stats['pos_err'] * 1000:.3f} mm, "
                     f"max covariance error {stats['cov_err']:.2e}, {seconds:.1f} s")
        for text in problems[:MAX_PROBLEMS]:
            print(f"  {text}")
        if len(problems) > MAX_PROBLEMS:
            print(f"  ... {len(problems) - MAX_PROBLEMS} more")
    label = "self-test" if args.self_test else "test-e2e"
    print(f"{label}: {len(made) - failed - xfailed} passed, {failed} failed, "
          f"{xfailed} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
