import argparse
import subprocess
import sys
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import rdp_scenes as rs  # noqa: E402
from rdp_scenes import rm  # noqa: E402

MAX_PROBLEMS = 20
COUNT_WORDS = range(2, 6)


# LOG AND DUMP
def parse_log(path):
    log = dict(compl=[], fetch=[], irq=[], bursts=[], fails=[], passed=False, lmax=0, end=0, resets=0)
    for line in Path(path).read_text().splitlines():
        tok = line.split()
        if not tok:
            continue
        if tok[0] == "COMPL" and len(tok) == 9:
            log["compl"].append((int(tok[1]), [int(x, 0) for x in tok[2:9]]))
        elif tok[0] == "FETCH":
            log["fetch"].append((int(tok[1]), int(tok[2], 0)))
        elif tok[0] == "IRQ":
            log["irq"].append(int(tok[1]))
        elif tok[0] == "RST":
            log["resets"] += 1
        elif tok[0] in ("AR", "AW", "B"):
            log["bursts"].append((tok[0], int(tok[1]), int(tok[2], 0), int(tok[3])))
        elif tok[0] == "LMAX":
            log["lmax"] = int(tok[1])
        elif tok[0] == "END":
            log["end"] = int(tok[1])
        elif tok[0] == "FAIL":
            log["fails"].append(line)
        elif line.strip() == "PASS":
            log["passed"] = True
    return log


def parse_dump(path):
    """Word address to value, from $writememh of the memory model."""
    words = {}
    addr = 0
    with open(path) as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line[0] == "@":
                addr = int(line[1:], 16)
                continue
            words[addr] = int(line, 16)
            addr += 1
    return words


def model_words(mem):
    words = {}
    for page, data in mem.pages.items():
        base = page * rm.Memory.PAGE // 8
        for k, value in enumerate(data.view("<u8")):
            words[base + k] = int(value)
    return words


# COMPARISON
def compare_memory(got, want, dont_care, buffers):
    """Mismatching words, named by buffer, outside the don't-care regions."""
    skip = set()
    for first, length in dont_care:
        skip.update(range(first // 8, (first + length + 7) // 8))
    problems = []
    bad = 0
    for word in sorted(set(got) | set(want)):
        if word in skip:
            continue
        g, w = got.get(word, 0), want.get(word, 0)
        if g != w:
            bad += 1
            if bad <= MAX_PROBLEMS // 2:
                problems.append(f"memory 0x{8 * word:010x} ({buffer_name(8 * word, buffers)}): "
                                f"0x{g:016x}, model 0x{w:016x}")
    if bad > MAX_PROBLEMS // 2:
        problems.append(f"... {bad} words differ in all")
    return problems


def buffer_name(addr, buffers):
    for name, first, length in buffers:
        if first <= addr < first + length:
            return f"{name} +0x{addr - first:x}"
    return "outside every output buffer"


def named_buffers(frames):
    names = {rm.BUFFER_ADC: "ADC", rm.BUFFER_RANGE_CUBE: "range cube",
             rm.BUFFER_DOPPLER_CUBE: "Doppler cube", rm.BUFFER_POWER_MAP: "power map",
             rm.BUFFER_DETECTIONS: "detection list"}
    out = []
    for k, frame in enumerate(frames):
        d = rm.decode_desc(frame["desc_bytes"]) if "desc_bytes" in frame else None
        if d is None:
            continue
        for buffer, first, length in rm.buffer_extents(d):
            out.append((f"frame {k} {names[buffer]}", first, length))
    return out


def expected_words(frame, res):
    """Words 0..5 the engine must give, or None where a range is allowed."""
    exp = frame["expect"]
    if exp == "model":
        return res["words"], None
    if exp == "bus_error":
        word0 = frame["status"] | frame["resp"] << 4 | frame["phase"] << 8
        tag = 0 if frame["phase"] == rm.PHASE_FETCH else res["tag"]
        return [word0, tag], res["words"]
    if exp == "aborted":
        return [rm.STATUS_ABORTED | frame["phase"] << 8, None], res["words"]
    raise ValueError(exp)


def compare_completion(k, frame, res, got):
    problems = []
    exact, upper = expected_words(frame, res)
    where = f"frame {k} (0x{frame['addr']:x}, {frame['expect']})"
    if upper is None:
        for w in range(6):
            if got[w] != exact[w]:
                problems.append(f"{where}: COMPL{w} 0x{got[w]:08x}, model 0x{exact[w]:08x}")
        return problems
    mask0 = 0xFFFF
    if got[0] & mask0 != exact[0] or (got[0] >> 16) & 1 > (upper[0] >> 16) & 1 or got[0] >> 17:
        problems.append(f"{where}: COMPL0 0x{got[0]:08x}, expected 0x{exact[0]:04x} "
                        f"with the overflow bit at most {(upper[0] >> 16) & 1}")
    tags = (exact[1],) if exact[1] is not None else (0, res["tag"])
    if got[1] not in tags:
        problems.append(f"{where}: COMPL1 0x{got[1]:08x}, expected one of "
                        + ", ".join(f"0x{t:08x}" for t in tags))
    for w in COUNT_WORDS:
        limit = upper[w] if frame.get("started", True) else 0
        if got[w] > limit:
            problems.append(f"{where}: COMPL{w} {got[w]} above the {limit} of the whole frame")
    return problems


def quiet_frames(frames, results, log):
    """MALFORMED and WINDOW frames move no data after their fetch."""
    problems = []
    fetches = iter(log["fetch"])
    marks = []
    for k, (frame, res) in enumerate(zip(frames, results)):
        fetched = frame["expect"] != "aborted" and not (
            res["status"] == rm.STATUS_WINDOW and res["detail"] == rm.BUFFER_DESCRIPTOR)
        if frame["expect"] == "aborted" and frame.get("started"):
            fetched = True
        if fetched:
            cycle = next(fetches, (None, None))[0]
            marks.append((k, cycle, res["status"] in (rm.STATUS_MALFORMED, rm.STATUS_WINDOW)))
    ends = [m[1] for m in marks[1:]] + [log["end"]]
    for (k, start, quiet), end in zip(marks, ends):
        if start is None:
            problems.append(f"frame {k}: no descriptor fetch seen")
            continue
        if not quiet:
            continue
        moved = [b for b in log["bursts"] if start < b[1] < end and b[0] != "B"
                 and not (b[0] == "AR" and b[3] == 8)]
        if moved:
            kind, cycle, addr, beats = moved[0]
            problems.append(f"frame {k}: {kind} at 0x{addr:x} of {beats} beats in cycle {cycle} "
                            f"after a {'MALFORMED' if res['status'] == 1 else 'WINDOW'} check")
    return problems


def fetch_spans(frames, log):
    """Frame index to (its fetch cycle, the next fetch cycle)."""
    cycles = []
    fetches = list(log["fetch"])
    for k, frame in enumerate(frames):
        found = [i for i, (_, addr) in enumerate(fetches) if addr == frame["addr"]]
        if found:
            cycles.append((k, fetches[found[0]][0]))
            del fetches[:found[0] + 1]
    ends = [c for _, c in cycles[1:]] + [log["end"]]
    return {k: (c, e) for (k, c), e in zip(cycles, ends)}


def ordering(frames, results, log):
    """Write responses against the Doppler reads and the posts."""
    problems = []
    writes = [b for b in log["bursts"] if b[0] == "AW"]
    answers = [b[1] for b in log["bursts"] if b[0] == "B"]
    for cycle in log["irq"]:
        sent = sum(1 for w in writes if w[1] < cycle)
        answered = sum(1 for c in answers if c < cycle)
        if answered < sent:
            problems.append(f"interrupt in cycle {cycle} with {sent - answered} write responses outstanding")
            break
    spans = fetch_spans(frames, log)
    for k, res in enumerate(results):
        d = res["desc"]
        if (d is None or res["status"] != rm.STATUS_OK or k not in spans
                or not (d["range_pass"] and d["doppler_pass"])):
            continue
        first = d["range_cube_addr"]
        last = first + 4 * d["n"] * d["c"] * d["channels"]
        start, end = spans[k]
        cube_writes = [n for n, w in enumerate(writes) if first <= w[2] < last and start <= w[1] < end]
        cube_reads = [b[1] for b in log["bursts"]
                      if b[0] == "AR" and first <= b[2] < last and start <= b[1] < end]
        if not cube_writes or not cube_reads or cube_writes[-1] >= len(answers):
            continue
        if cube_reads[0] <= answers[cube_writes[-1]]:
            problems.append(f"frame {k}: range cube read in cycle {cube_reads[0]} before the last "
                            f"range-pass write response in cycle {answers[cube_writes[-1]]}")
    return problems


# ONE SCENE
def check(out, name, scene, group):
    log = parse_log(out / f"{name}.log")
    problems = [] if log["passed"] else ["testbench did not print PASS"]
    problems += [f"testbench: {line}" for line in log["fails"][:5]]
    notes = []
    cycles = []
    results, mem, dont_care = rs.expectations(scene)
    for frame in scene.frames:
        frame["desc_bytes"] = scene.mem.read_bytes(frame["addr"], 64)

    for k, (frame, res) in enumerate(zip(scene.frames, results)):
        if k >= len(log["compl"]):
            problems.append(f"frame {k}: no completion in the log")
            continue
        cycle, got = log["compl"][k]
        problems += compare_completion(k, frame, res, got)
        if scene.bounded and res["desc"] is not None and got[6] > rs.bound(res["desc"], max(log["lmax"], 1)):
            problems.append(f"frame {k}: COMPL6 {got[6]} above the bound "
                            f"{rs.bound(res['desc'], max(log['lmax'], 1)):.0f}")
        cycles.append(got[6])
    if cycles:
        shown = ", ".join(str(c) for c in cycles[:8]) + (", ..." if len(cycles) > 8 else "")
        notes.append(f"CYCLES (COMPL6) {shown}; largest {max(cycles)}")
    if len(log["compl"]) > len(scene.frames):
        problems.append(f"{len(log['compl']) - len(scene.frames)} completions more than accepted pushes")
    if scene.burst_log:
        problems += quiet_frames(scene.frames, results, log)
        if log["resets"] == 0:
            problems += ordering(scene.frames, results, log)

    dump = out / f"{name}.dump"
    if not dump.exists():
        problems.append("no memory dump")
    else:
        problems += compare_memory(parse_dump(dump), model_words(mem), dont_care,
                                   named_buffers(scene.frames))
    if dump.exists():
        problems += target_checks(scene, parse_dump(dump), log)
    if group in ("perf", "bound"):
        problems += figures(scene, results, log, group, notes)
    return problems, notes


def target_checks(scene, words, log):
    """Every point target has a record within one bin in the engine's list."""
    problems = []
    for k, frame in enumerate(scene.frames):
        if not frame.get("targets"):
            continue
        d = rm.decode_desc(frame["desc_bytes"])
        found = []
        count = log["compl"][k][1][2] if k < len(log["compl"]) else 0
        for index in range(min(d["capacity"], count)):
            addr = (d["det_list_addr"] + 16 * index) // 8
            if addr not in words:
                break
            data = words[addr].to_bytes(8, "little") + words.get(addr + 1, 0).to_bytes(8, "little")
            found.append(rm.decode_record(data))
        for rng_bin, dop_bin in frame["targets"]:
            true_r, true_d = round(rng_bin), round(dop_bin) % d["c"]
            near = [r for r in found if abs(r["range_bin"] - true_r) <= 1
                    and min(abs(r["doppler_bin"] - true_d), d["c"] - abs(r["doppler_bin"] - true_d)) <= 1]
            if not near:
                problems.append(f"frame {k}: no detection within one bin of the target at range "
                                f"{rng_bin:.2f}, Doppler {dop_bin:.2f}")
    return problems


# FIGURES
def figures(scene, results, log, group, notes):
    """Frame times against the targets, or completions against the bound B."""
    problems = []
    fetch = iter(log["fetch"])
    irqs = log["irq"]
    for k, (frame, res) in enumerate(zip(scene.frames, results)):
        d = res["desc"]
        start = next(fetch, (None, None))[0] if d is not None else None
        after = [c for c in irqs if start is not None and c > start]
        if start is None or not after or k >= len(log["compl"]):
            problems.append(f"frame {k}: no fetch or no interrupt to time")
            continue
        word6 = log["compl"][k][1][6]
        cycles = max(after[0] - start, word6)
        if group == "perf":
            n, c, a, r = d["n"], d["c"], d["channels"], d["r_bins"]
            samples = n * c * a + r * c * a
            if frame.get("target"):
                limit = frame["target"]
            elif a >= 4:
                limit = 1.1 * samples + 20_000
            else:
                limit = 1.1 * samples + 2 * r * c + 20_000
            ok = cycles <= limit
            notes.append(f"PERF frame {k} N {n} C {c} A {a} R {r}: {cycles} cycles "
                         f"(COMPL6 {word6}), limit {limit:.0f}, {cycles / limit:.3f} of it "
                         f"{'ok' if ok else 'OVER'}")
        else:
            limit = rs.bound(d, max(log["lmax"], 1))
            ok = cycles <= limit
            notes.append(f"BOUND frame {k} status {res['status'] if frame['expect'] == 'model' else frame['expect']}: "
                         f"{cycles} cycles (COMPL6 {word6}), B {limit:.0f} with L {log['lmax']}, "
                         f"ratio {cycles / limit:.3f} {'ok' if ok else 'OVER'}")
        if not ok:
            problems.append(f"frame {k}: {cycles} cycles, limit {limit:.0f}")
    return problems


# KNOWN FAILURES
def known_failures(path=HERE / "known_failures.txt"):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


def run_sim(binary, cmd, log, max_cycles, seed):
    with open(log.with_suffix(".out"), "w") as fh:
        t0 = time.time()
        proc = subprocess.run([str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                               f"+CMD={cmd}", f"+LOG={log}", f"+MAX_CYCLES={max_cycles}"],
                              stdout=fh, stderr=subprocess.STDOUT)
    return proc.returncode, time.time() - t0


def main(argv):
    ap = argparse.ArgumentParser(description="Run the range-Doppler scenes and compare them with the model.")
    ap.add_argument("--build", default="default", choices=sorted(rs.BUILDS))
    ap.add_argument("--group", default="test", choices=sorted(SCENE_GROUPS))
    ap.add_argument("--bin", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--check-only", action="store_true", help="compare the logs of an earlier run")
    ap.add_argument("--fail-fast", action="store_true",
                    help="start no further scene after the first failure, as for mutant runs")
    ap.add_argument("names", nargs="*")
    args = ap.parse_args(argv)

    table = SCENE_GROUPS[args.group]
    names = args.names or list(table)
    out = Path(args.out) / args.build / args.group
    made = []
    for name in names:
        if name not in table:
            print(f"FAIL unknown scene {name}")
            return 1
        seed = zlib.crc32(f"{args.build}/{name}".encode()) % 100_000
        scene = table[name](args.build, seed)
        scene.name = name
        made.append((name, scene, scene.write_files(out)))
    binary = Path(args.bin)
    if not binary.exists():
        print(f"FAIL testbench binary {binary} is missing")
        return 1

    def job(item):
        name, scene, cmd = item
        (out / f"{name}.log").unlink(missing_ok=True)
        (out / f"{name}.dump").unlink(missing_ok=True)
        return name, run_sim(binary, cmd, out / f"{name}.log", scene.limit + 100_000, scene.seed)
    known = known_failures()
    counts = {"PASS": 0, "XPASS": 0, "FAIL": 0, "XFAIL": 0}

    def report(name, scene, rc, seconds):
        test = f"{args.build}/{name}"
        if (out / f"{name}.log").exists():
            problems, notes = check(out, name, scene, args.group)
        else:
            problems, notes = ["no log"], []
        if rc != 0:
            problems.insert(0, f"testbench exit code {rc} (see {out / name}.out)")
        for text in notes:
            if text.startswith(("PERF", "BOUND", "CYCLES")):
                print(f"  {text}")
        listed = test in known or name in known
        reason = known.get(test, known.get(name))
        if not problems:
            word = "XPASS" if listed else "PASS"
        elif listed:
            word = "XFAIL"
        else:
            word = "FAIL"
        counts[word] += 1
        print(f"{word} {test}: {len(scene.frames)} frames, {seconds:.1f} s"
              + (f" (listed: {reason})" if listed else ""))
        for text in problems[:MAX_PROBLEMS]:
            print(f"  {text}")
        return word

    if args.check_only:
        for name, scene, _ in made:
            report(name, scene, 0, 0.0)
    else:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [(name, scene, pool.submit(job, (name, scene, cmd))) for name, scene, cmd in made]
            for name, scene, future in futures:
                if future.cancelled():
                    continue
                _, (rc, seconds) = future.result()
                if report(name, scene, rc, seconds) == "FAIL" and args.fail_fast:
                    for _, _, rest in futures:
                        rest.cancel()
    failed, xfailed = counts["FAIL"], counts["XFAIL"]
    print(f"test-rdp {args.build} {args.group}: {counts['PASS'] + counts['XPASS']} passed, "
          f"{failed} failed, {xfailed} known failures")
    return 1 if failed else 0


SCENE_GROUPS = {
    "test": {
        "range_only": rs.scene_range_only,
        "doppler_only": rs.scene_doppler_only,
        "both": rs.scene_both,
        "channels": rs.scene_channels,
        "largest": rs.scene_largest,
        "saturate": rs.scene_saturate,
        "registers": rs.scene_registers,
        "busy": rs.scene_busy,
        "rd1": rs.scene_rd1,
        "malformed": rs.scene_malformed,
        "window": rs.scene_window,
        "window_wrap": rs.scene_window_wrap,
        "read_errors": rs.scene_read_errors,
        "write_errors": rs.scene_write_errors,
        "soft_reset": rs.scene_soft_reset,
        "cfar_targets": rs.scene_cfar_targets,
        "cfar_capacity": rs.scene_cfar_capacity,
        "random_frames": rs.scene_random_frames,
        "traffic_fast": rs.scene_traffic_fast,
        "traffic_slow": rs.scene_traffic_slow,
        "targets_small": rs.scene_targets_small,
        "targets_large": rs.scene_targets_large,
        "rd4_ends": rs.scene_rd4_ends,
        "error_ends_range": rs.scene_error_ends_range,
        "error_ends_doppler": rs.scene_error_ends_doppler,
        "soft_reset_phases": rs.scene_soft_reset_phases,
        "queues_full": rs.scene_queues_full,
    },
    "perf": {
        "perf_main": rs.scene_perf_main,
        "perf_small_ends": rs.scene_perf_small_ends,
        "perf_large_n": rs.scene_perf_large_n,
        "perf_large_c": rs.scene_perf_large_c,
        "perf_large_nc": rs.scene_perf_large_nc,
        "perf_cfar_bound": rs.scene_perf_cfar_bound,
    },
    "bound": {
        "bound": rs.scene_bound,
    },
}

if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
