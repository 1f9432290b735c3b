#!/usr/bin/env python3
import argparse
import fnmatch
import hashlib
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
EXPRESSION_KINDS = {"cond_then", "cond_else"}
LARGEST = 10


class ReportError(Exception):
    pass


# DATA
def read_points(path):
    """Hit counts summed over instances, keyed by file, line, column, kind.
    Cover points of the testbench are keyed by file, line and name."""
    points = defaultdict(int)
    spans = {}
    users = defaultdict(int)
    text = Path(path).read_text()
    if not text.startswith("# SystemC::Coverage"):
        raise ReportError(f"{path} is not a coverage file")
    for number, line in enumerate(text.splitlines()[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: unreadable line")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        if not {"f", "l", "t"} <= fields.keys():
            raise ReportError(f"{path}:{number}: missing fields")
        if fields["t"] in ("user", "covergroup"):
            label = fields.get("h") if fields["t"] == "covergroup" else fields.get("o")
            if label is None:
                raise ReportError(f"{path}:{number}: cover point without a name")
            users[(os.path.normpath(fields["f"]), int(fields["l"]), label)] += int(match[2])
            continue
        if "o" not in fields:
            raise ReportError(f"{path}:{number}: missing fields")
        name = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"]
        name = os.path.normpath(name)
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        points[key] += int(match[2])
        if fields["o"] not in EXPRESSION_KINDS:
            spans[key] = source_lines(fields.get("S", ""))
    return points, spans, users


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# SIMULATORS AND THEIR SOURCES
def check_simulators(folders):
    """Runs per simulator, and the sources that changed since it was built.
    Each simulator keeps the hashes of its sources in <name>.sources and the
    data of its runs in coverage/ beside it."""
    problems, built = [], set()
    manifests = sorted(m for folder in folders if Path(folder).is_dir()
                       for m in Path(folder).rglob("*.sources"))
    if not manifests:
        problems.append(f"no simulator found under {' '.join(folders)}")
    for manifest in manifests:
        runs = len(list((manifest.parent / "coverage").glob("*.dat")))
        print(f"simulator {manifest.with_suffix('')}: {runs} runs")
        if runs == 0:
            problems.append(f"simulator {manifest.with_suffix('')} wrote no coverage data")
        for number, line in enumerate(manifest.read_text().splitlines(), start=1):
            digest, _, name = line.partition("  ")
            if not name:
                problems.append(f"{manifest}:{number}: unreadable line")
                continue
            built.add(os.path.normpath(name))
            source = Path(name)
            if not source.is_file():
                problems.append(f"{name} is gone since {manifest.with_suffix('')} was built")
            elif hashlib.sha256(source.read_bytes()).hexdigest() != digest:
                problems.append(f"{name} changed since {manifest.with_suffix('')} was built")
    return problems, built


# EXCLUSIONS
def read_exclusions(path):
    """Entries are 'file <glob>', 'synthesis-off <glob>', 'function <glob>
    <name>', 'text <glob> <whole text of a line>' or 'cover <glob of a cover
    point name>', each followed by ' | reason'."""
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        rule, sep, reason = raw.partition(" | ")
        words = rule.split(maxsplit=3)
        if not sep or not reason.strip() or not words:
            raise ReportError(f"{path}:{number}: entry without a reason")
        if words[0] in ("file", "synthesis-off", "cover") and len(words) == 2:
            entries.append((words[0], words[1], None, number))
        elif words[0] == "function" and len(words) == 3:
            entries.append((words[0], words[1], words[2], number))
        elif words[0] == "text" and len(words) >= 3:
            entries.append((words[0], words[1], rule.split(maxsplit=2)[2].strip(), number))
        else:
            raise ReportError(f"{path}:{number}: unreadable entry")
    return entries


def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS regions, the directives included."""
    lines, stack = set(), []
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        word = text.strip().split(maxsplit=1)
        head = word[0] if word else ""
        if head in ("`ifdef", "`ifndef"):
            stack.append(head == "`ifndef" and word[1].split()[0] == "SYNTHESIS")
        elif head in ("`else", "`elsif") and stack:
            stack[-1] = False
        inside = any(stack)
        if head == "`endif" and stack:
            inside = inside or stack.pop()
        if inside:
            lines.add(number)
    return lines


def function_lines(path, function):
    lines, inside = set(), False
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        inside = inside or re.search(rf"\bfunction\b.*\b{function}\s*\(", text) is not None
        if inside:
            lines.add(number)
            inside = re.match(r"\s*endfunction\b", text) is None
    return lines


def excluded_lines(entries, files):
    """Excluded line numbers per file, and the entries that matched nothing."""
    result = defaultdict(set)
    whole = set()
    stale = []
    for kind, pattern, extra, number in entries:
        if kind == "cover":
            continue
        matched = [name for name in files if fnmatch.fnmatch(name, pattern)]
        if kind == "file":
            whole.update(matched)
        elif kind == "synthesis-off":
            found = False
            for name in matched:
                region = synthesis_off_lines(name)
                result[name] |= region
                found = found or bool(region)
            matched = matched if found else []
        elif kind == "function":
            found = False
            for name in matched:
                region = function_lines(name, extra)
                result[name] |= region
                found = found or bool(region)
            matched = matched if found else []
        else:
            found = False
            for name in matched:
                lines = Path(name).read_text().splitlines()
                region = {number for number, text in enumerate(lines, start=1)
                          if text.strip() == extra}
                result[name] |= region
                found = found or bool(region)
            matched = matched if found else []
        if not matched:
            stale.append(number)
    return result, whole, stale


# SUMMARY
def line_text(name, number, cache={}):
    """Source text of a line, or None past the end of a file edited since the run."""
    if name not in cache:
        cache[name] = Path(name).read_text().splitlines()
    return cache[name][number - 1] if number <= len(cache[name]) else None


def property_label(name, number):
    """Label of a cover property, written on its own line or the line above."""
    for text in (line_text(name, number) or "", line_text(name, number - 1) or ""):
        match = re.match(r"\s*(\w+)\s*:(?!:)", text)
        if match:
            return match[1]
    return "cover"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main(argv):
    ap = argparse.ArgumentParser(description="Line and branch coverage per RTL file.")
    ap.add_argument("--data", required=True)
    ap.add_argument("--exclude", required=True)
    ap.add_argument("--min", type=float, default=90.0)
    ap.add_argument("--sims", nargs="+", required=True,
                    help="folders that hold the simulators of the test suites")
    ap.add_argument("--rtl", default="rtl")
    ap.add_argument("--core", default="rtl/ovf_core.f")
    args = ap.parse_args(argv)

    problems = []
    try:
        points, spans, users = read_points(args.data)
        entries = read_exclusions(args.exclude)
    except (OSError, ValueError, ReportError) as error:
        print(f"FAIL {error}")
        return 1

    # The data must come from simulators built from the sources as they are now
    found, built = check_simulators(args.sims)
    problems += found
    named = {name for name, *_ in points} | {name for name, *_ in users}
    for name in sorted(named):
        if name.startswith(("rtl/", "dv/")) and name not in built:
            problems.append(f"{name} has coverage data but no simulator lists it among its sources")

    rtl_files = sorted(str(p) for p in Path(args.rtl).rglob("*.sv"))
    excluded, whole, stale = excluded_lines(entries, rtl_files)
    for number in stale:
        problems.append(f"exclusion on line {number} of {args.exclude} matches nothing")

    # A line counts as hit only when every point on it was hit, as in
    # verilator_coverage --annotate
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for key, count in points.items():
        name, line, _, kind, label = key
        if name not in rtl_files or name in whole:
            continue
        if key in spans:
            for number in spans[key]:
                if number not in excluded[name]:
                    old = line_hits[name].get(number)
                    line_hits[name][number] = count if old is None else min(old, count)
        if label in BRANCH_KINDS and line not in excluded[name]:
            branches[name][1] += 1
            branches[name][0] += count > 0

    # Every core module with procedural code must have been simulated
    core = {"rtl/ovf_top.sv"}
    listings = [args.core]
    while listings:
        listing = Path(listings.pop())
        if not listing.exists():
            continue
        for line in listing.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line.startswith("-f "):
                listings.append(line[3:].strip())
            elif line.endswith(".sv"):
                core.add(line)
    core = {name for name in core
            if re.search(r"\balways(_ff|_comb|_latch)?\b", Path(name).read_text())}

    print(f"\n{'file':34} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        if name in whole:
            print(f"{name:34} {'excluded':>15}")
            continue
        hits = line_hits.get(name, {})
        line_hit = sum(1 for count in hits.values() if count > 0)
        branch_hit, branch_total = branches[name]
        if not hits and not branch_total:
            print(f"{name:34} {'no points':>15}")
            if name in core:
                problems.append(f"{name} is in the core but has no coverage data")
            continue
        totals = [a + b for a, b in zip(totals, (line_hit, len(hits), branch_hit, branch_total))]
        print(f"{name:34} {line_hit:>7}/{len(hits):<7} {percent(line_hit, len(hits)):6.1f} "
              f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:>7}/{totals[1]:<7} {line_pct:6.1f} "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_pct:6.1f}")

    # Largest uncovered areas: runs of missed lines, gaps of unmeasured lines allowed
    areas = []
    for name, hits in line_hits.items():
        run = []
        for number in sorted(hits):
            if hits[number] == 0:
                run.append(number)
            elif run:
                areas.append((len(run), name, run[0], run[-1]))
                run = []
        if run:
            areas.append((len(run), name, run[0], run[-1]))
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    print("\nlargest uncovered areas")
    for size, name, first, last in areas[:LARGEST]:
        text = (line_text(name, first) or "").strip()
        print(f"  {name}:{first}-{last} {size} lines  {text[:60]}")

    # Verilator 5.052 never counts a case or if arm whose statement is a return
    returns = 0
    for name, hits in line_hits.items():
        if any(line_text(name, number) is None for number in hits):
            problems.append(f"{name} is shorter than its coverage data, so it changed after the run")
        returns += sum(1 for number, count in hits.items()
                       if count == 0 and re.search(r"\breturn\b", line_text(name, number) or ""))
    print(f"missed lines that hold a return: {returns}")

    print(f"\nuser cover points: {len(users)}")
    waived = {number: pattern for kind, pattern, _, number in entries if kind == "cover"}
    used = set()
    for (name, line, label), count in sorted(users.items(), key=str):
        label = property_label(name, line) if label == "cover" else label
        matches = [number for number, pattern in waived.items() if fnmatch.fnmatch(label, pattern)]
        used.update(matches)
        note = "  excluded" if matches else ""
        print(f"  {name}:{line} {label} {count}{note}")
        if count == 0 and not matches:
            problems.append(f"cover point {name}:{line} {label} never hit")
    for number in sorted(set(waived) - used):
        problems.append(f"exclusion on line {number} of {args.exclude} matches nothing")

    if line_pct < args.min:
        problems.append(f"line coverage {line_pct:.1f}% is below {args.min:g}%")
    if branch_pct < args.min:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {args.min:g}%")
    print()
    for text in problems:
        print(f"FAIL {text}")
    if not problems:
        print(f"PASS line {line_pct:.1f}%, branch {branch_pct:.1f}%")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
