#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_ROOT = pathlib.Path(os.environ.get("BUILD") or ROOT / "build").resolve()
# Set for the block in main()
TABLE = ROOT / "dv/mutants/table.tsv"
WORK = BUILD_ROOT / "mutants"
PREFIX = "m"
CORE = "rtl/ovf_core.f"
COLUMNS = ["id", "unit", "class", "operator", "file", "line", "test", "old", "new", "disposition"]
MAX_WAIVED = 2
LIVE_ROWS = 30

# UNITS
# Each RTL file names the make goal of the testbench that exercises it. Quotas
# (control, datapath) add up to 15 of each. Files under "datapath" hold no
# control logic whatever their signal names say.
UNIT_TESTS = {
    "fma": {
        "quota": (1, 3),
        "files": {
            "rtl/ovf_fma.sv": "test-fma",
            "rtl/ovf_fma_mul.sv": "test-fma",
            "rtl/ovf_fma_lzc.sv": "test-fma",
        },
        "datapath": ["rtl/ovf_fma_mul.sv", "rtl/ovf_fma_lzc.sv"],
    },
    "meas": {
        "quota": (1, 3),
        "files": {
            f"rtl/ovf_meas{name}.sv": "test-meas"
            for name in ["", "_pkg", "_xmul", "_xadd", "_recip", "_octant", "_reduce",
                         "_pack", "_fadd", "_residual"]
        },
    },
    "engine": {
        "quota": (2, 3),
        "files": {
            "rtl/ovf_lane.sv": "test-engine",
            "rtl/ovf_useq.sv": "test-engine",
            "rtl/ovf_mx_engine.sv": "test-engine",
        },
    },
    "unit": {
        "quota": (4, 2),
        "files": {
            "rtl/ovf_apb_regs.sv": "test-unit HOST_TESTS=tb_apb_regs",
            "rtl/ovf_client_queue.sv": "test-unit HOST_TESTS=tb_client_queue",
            "rtl/ovf_axi_mgr.sv": "test-unit HOST_TESTS=tb_axi_mgr",
            "rtl/ovf_axi_rd.sv": "test-unit HOST_TESTS=tb_axi_mgr",
            "rtl/ovf_axi_wr.sv": "test-unit HOST_TESTS=tb_axi_mgr",
            "rtl/ovf_axi_issue.sv": "test-unit HOST_TESTS=tb_axi_mgr",
            "rtl/ovf_axi_resp.sv": "test-unit HOST_TESTS=tb_axi_mgr",
            "rtl/ovf_part_guard.sv": "test-unit HOST_TESTS=tb_part_guard",
            "rtl/ovf_fifo.sv": "test-unit",
            "rtl/ovf_rr_arb.sv": "test-unit",
        },
    },
    "frame": {
        "quota": (4, 1),
        "files": {
            "rtl/ovf_sched.sv": "test-frame FRAME_TESTS=tb_sched",
            "rtl/ovf_frame_ctl.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_run.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_check.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_rd.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_walk.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_next.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_end.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_frame_load.sv": "test-frame FRAME_TESTS=tb_frame",
            "rtl/ovf_prio_enc.sv": "test-frame FRAME_TESTS=tb_frame",
        },
    },
    "gatetrack": {
        "quota": (3, 3),
        "files": {
            "rtl/ovf_det_store.sv": "test-gatetrack",
            "rtl/ovf_gate_pkg.sv": "test-gatetrack",
            "rtl/ovf_gate.sv": "test-gatetrack",
            "rtl/ovf_gate_birth.sv": "test-gatetrack",
            "rtl/ovf_gate_scan.sv": "test-gatetrack",
            "rtl/ovf_gate_cand.sv": "test-gatetrack",
            "rtl/ovf_gate_match.sv": "test-gatetrack",
            "rtl/ovf_gate_slots.sv": "test-gatetrack",
            "rtl/ovf_gate_port.sv": "test-gatetrack",
            "rtl/ovf_track_mgr.sv": "test-gatetrack",
            "rtl/ovf_track_finish.sv": "test-gatetrack",
            "rtl/ovf_track_out.sv": "test-gatetrack",
        },
    },
}

# The range-Doppler engine keeps a table of its own. Its AXI manager, FFT and
# CFAR have testbenches of their own, the other units run in top-level scenes.
RDP_TOP_TEST = "test-rdp-mutant"
RDP_UNIT_TESTS = {
    "fft": {
        "quota": (2, 4),
        "files": {
            f"rtl/rdp/ovf_rdp_fft{name}.sv": "test-rdp-fft"
            for name in ["", "_stage", "_butterfly", "_twiddle", "_delay", "_reorder"]
        },
        "datapath": ["rtl/rdp/ovf_rdp_fft_butterfly.sv", "rtl/rdp/ovf_rdp_fft_twiddle.sv"],
    },
    "cfar": {
        "quota": (3, 3),
        "files": {
            f"rtl/rdp/ovf_rdp_cfar{name}.sv": "test-rdp-cfar"
            for name in ["", "_walk", "_ring", "_columns", "_doppler", "_test"]
        },
    },
    "axi": {
        "quota": (3, 1),
        "files": {
            f"rtl/rdp/ovf_rdp_axi{name}.sv": "test-rdp-axi"
            for name in ["", "_rd", "_wr", "_split"]
        },
    },
    "seq": {
        "quota": (3, 2),
        "files": {
            f"rtl/rdp/ovf_rdp_{name}.sv": RDP_TOP_TEST for name in ["seq", "check", "addr"]
        },
    },
    "host": {
        "quota": (2, 0),
        "files": {f"rtl/rdp/ovf_rdp_{name}.sv": RDP_TOP_TEST for name in ["regs", "queue"]},
    },
    "feed": {
        "quota": (2, 5),
        "files": {
            f"rtl/rdp/ovf_rdp_{name}.sv": RDP_TOP_TEST
            for name in ["tile", "window", "integ", "records"]
        },
    },
}

BLOCKS = {
    "tracker": {"table": "dv/mutants/table.tsv", "prefix": "m", "work": "mutants",
                "core": "rtl/ovf_core.f", "units": UNIT_TESTS},
    "rdp": {"table": "dv/rdp/mutants/table.tsv", "prefix": "r", "work": "mutants-rdp",
            "core": "rtl/rdp/ovf_rdp.f", "units": RDP_UNIT_TESTS},
}

# LINE CLASSES
CONTROL_WORDS = set("""
    state next valid ready req ack grant gnt en enable busy done start last count cnt
    credit credits full empty push pop fire stall flush irq err error fault abort phase pending
    ptr head tail sel select lock idle active step cursor rounds we wr rd write read issue hold
    clear kill beat beats len burst outstanding occupancy level turn deficit budget soft tick
    timer wait go run mode cmd pc branch loop jump halt call ret seq load store commit drain
    fetch owner allowed refuse refused match matched live tag hazard conflict bypass ctl taken
""".split())
ENABLE_WORDS = set("""
    en enable valid ready req ack grant gnt push pop fire start done load we write read stall
    clear issue hold go take advance accept last busy kill flush commit
""".split())
SKIP_FIRST = set("""
    logic input output inout wire reg bit int integer localparam parameter typedef module
    endmodule function endfunction package endpackage import genvar task endtask struct enum
    case unique priority endcase for begin end else generate endgenerate always_ff always_comb
    always_latch initial return automatic while
""".split())
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
SIZED = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
DECIMAL = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def names_any(code, words):
    return any(set(name.lower().split("_")) & words for name in IDENT.findall(code))


def is_control(code, case_control):
    return case_control or names_any(code, CONTROL_WORDS)


def eligible_lines(path, datapath_only=False):
    """Yield (line number, stripped text, class) for lines outside simulation-only code."""
    depth = 0
    case_stack = []
    in_block_comment = False
    in_reset = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if re.match(r"`(ifdef|ifndef)\s+SYNTHESIS", text) or (depth and text.startswith("`if")):
            depth += 1
            continue
        if depth:
            depth -= text.startswith("`endif")
            continue
        code, _ = split_comment(text)
        # Reset values are left alone
        if "rst_ni" in code and code.startswith("if"):
            in_reset = True
            continue
        if in_reset:
            in_reset = not code.startswith("end")
            continue
        first = IDENT.match(code)
        case_match = re.match(r"(unique\s+|priority\s+)?case[z]?\s*\((.*)\)", code)
        if case_match:
            case_stack.append(is_control(case_match.group(2), False))
        elif code.startswith("endcase") and case_stack:
            case_stack.pop()
        if not code or code.startswith("`") or "rst_ni" in code or "$" in code:
            continue
        if first and first.group(0) in SKIP_FIRST and not code.startswith(("else if", "if")):
            continue
        if re.match(r"\w+\s*:\s*(begin)?$", code) or code.startswith((".", ")", "#")):
            continue
        if re.search(r"begin\s*:\s*\w+$", code) or re.match(r"[A-Z]\w*\s*=", code):
            continue
        control = not datapath_only and is_control(code, bool(case_stack) and case_stack[-1])
        klass = "control" if control else "datapath"
        if mutations(code):
            yield number, text, klass


# MUTATION OPERATORS
def expression_span(code):
    """Span of the code that holds an expression: an if condition or an assignment's right side."""
    match = re.match(r"(else\s+)?if\s*\(", code)
    if match:
        depth = 0
        for index in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                return match.end(), index, True
        return None
    match = re.match(r"(assign\s+)?[A-Za-z_][\w.\[\]:+\-*' ]*?\s(<=|=)\s", code)
    if match:
        return match.end(), len(code), False
    if re.match(r"\w+(\s*,\s*\w+)*\s*:\s", code):
        return code.index(":") + 1, len(code), False
    return 0, len(code), False


def top_level_terms(region, separator):
    """Split a region at separators outside parentheses, or return None."""
    depth = 0
    cuts = []
    for index, char in enumerate(region):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if depth < 0:
            return None
        if depth == 0 and region.startswith(separator, index):
            if separator == " | " and region.startswith(" || ", index):
                continue
            cuts.append(index)
    return cuts if depth == 0 else None


def mutations(code):
    """Every (operator, new code) pair the fixed operator list allows on one line."""
    span = expression_span(code)
    if span is None:
        return []
    start, end, is_if = span
    region = code[start:end].rstrip(";").rstrip()
    end = start + len(region)
    found = []

    def replace(offset, length, text):
        return code[:start + offset] + text + code[start + offset + length:]

    if is_if:
        condition = region
        inverted = condition[1:] if re.fullmatch(r"!\w+(\[[^\]]*\])?", condition) else f"!({condition})"
        found.append(("invert-condition", replace(0, len(region), inverted)))
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", region):
        swap = "!=" if match.group(1) == "==" else "=="
        found.append(("swap-eq-ne", replace(match.start(), 2, swap)))
    for match in re.finditer(r" (<=|<|>=|>) ", region):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        found.append(("swap-lt-le", replace(match.start() + 1, len(match.group(1)), swap)))
    for old, new in ((" && ", " || "), (" || ", " && "), (" & ", " | "), (" | ", " & ")):
        for match in re.finditer(re.escape(old), region):
            found.append(("swap-and-or", replace(match.start(), len(old), new)))
    for old, new in ((" + ", " - "), (" - ", " + ")):
        for match in re.finditer(re.escape(old), region):
            found.append(("swap-add-sub", replace(match.start(), len(old), new)))
    bracket_depth = [0] * (len(region) + 1)
    for index, char in enumerate(region):
        bracket_depth[index + 1] = bracket_depth[index] + {"[": 1, "]": -1}.get(char, 0)
    for match in SIZED.finditer(region):
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = (int(digits, {"d": 10, "h": 16, "b": 2}[base]) + 1) % (1 << width)
        text = f"{width}'{base}" + {"d": f"{value}", "h": f"{value:x}", "b": f"{value:b}"}[base]
        found.append(("const-off-by-one", replace(match.start(), len(match.group(0)), text)))
    for match in DECIMAL.finditer(region):
        if bracket_depth[match.start()] == 0:
            text = str(int(match.group(1)) + 1)
            found.append(("const-off-by-one", replace(match.start(), len(match.group(1)), text)))
    for separator in (" || ", " | "):
        cuts = top_level_terms(region, separator)
        if cuts:
            bounds = [0] + cuts + [len(region)]
            for term in range(len(cuts) + 1):
                if term == 0:
                    left, right = 0, cuts[0] + len(separator)
                else:
                    left, right = bounds[term], bounds[term + 1]
                found.append(("drop-or-term", replace(left, right - left, "")))
    if names_any(region if is_if else code[:start], ENABLE_WORDS) and (is_if or code.endswith(";")):
        for value in "01":
            found.append((f"stuck-at-{value}", replace(0, len(region), f"1'b{value}")))
    return [(operator, new) for operator, new in found if new != code]


# TABLE
def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def is_removed(row):
    return row["disposition"].startswith("removed:")


def live_rows():
    return [row for row in read_table() if not is_removed(row)]


def append_rows(rows):
    with TABLE.open("a") as table:
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def random_source(seed, directory):
    """A fixed byte stream for shuf, so every draw can be repeated."""
    path = pathlib.Path(directory) / hashlib.sha256(seed.encode()).hexdigest()[:16]
    with path.open("wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffle(items, seed, directory):
    listing = pathlib.Path(directory) / "items"
    listing.write_text("".join(f"{item}\n" for item in items))
    source = random_source(seed, directory)
    result = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    return result.stdout.splitlines()


def draw(unit, files=None):
    config = UNIT_TESTS[unit]
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    live = [row for row in rows if row["unit"] == unit and not is_removed(row)]
    wanted = {"control": config["quota"][0], "datapath": config["quota"][1]}
    for row in live:
        wanted[row["class"]] -= 1
    remaining = sum(config["quota"]) - len(live)
    if remaining <= 0:
        print(f"draw {unit}: the unit already holds its {sum(config['quota'])} rows")
        return
    wanted = {klass: max(count, 0) for klass, count in wanted.items()}
    if sum(wanted.values()) < remaining:
        wanted = {klass: remaining for klass in wanted}
    candidates = {}
    for name in config["files"]:
        # A redraw can be held to the files that replaced the removed lines
        if files and name not in files:
            continue
        path = ROOT / name
        if not path.is_file():
            sys.exit(f"draw {unit}: {name} is missing")
        if "Generated" in path.read_text().splitlines()[0]:
            continue
        for number, text, klass in eligible_lines(path, name in config.get("datapath", [])):
            if (name, text) not in taken:
                candidates[f"{name}:{number}"] = (text, klass)
    new_rows = []
    next_id = max([int(row["id"][len(PREFIX):]) for row in rows] + [0]) + 1
    with tempfile.TemporaryDirectory() as scratch:
        for key in shuffle(sorted(candidates), f"lines:{unit}:{len(rows)}", scratch):
            text, klass = candidates[key]
            if wanted[klass] <= 0 or remaining <= 0:
                continue
            wanted[klass] -= 1
            remaining -= 1
            name, number = key.rsplit(":", 1)
            code, comment = split_comment(text)
            choices = {f"{operator}\t{new}": (operator, new) for operator, new in mutations(code)}
            choice = shuffle(sorted(choices), f"operator:{key}:{text}", scratch)[0]
            operator, new = choices[choice]
            new_rows.append({
                "id": f"{PREFIX}{next_id:02d}", "unit": unit, "class": klass, "operator": operator,
                "file": name, "line": number, "test": config["files"][name], "old": text,
                "new": f"{new} {comment}".rstrip(), "disposition": "",
            })
            next_id += 1
    if remaining > 0:
        print(f"draw {unit}: too few candidate lines, {remaining} rows short")
    append_rows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['class']:8s} {row['file']}:{row['line']} {row['operator']}")


# RUNS
def locate(row, lines, path=None):
    """Line index of the row's old text: its own line, or the one unique line that moved."""
    # Realigned spacing does not change the line
    old = " ".join(row["old"].split())
    index = int(row["line"]) - 1
    if index < len(lines) and " ".join(lines[index].split()) == old:
        return index
    matches = [number for number, text in enumerate(lines) if " ".join(text.split()) == old]
    # A copy of the line in a reset branch is never the mutated one
    if len(matches) > 1 and path is not None:
        eligible = {number - 1 for number, _, _ in eligible_lines(path)}
        matches = [number for number in matches if number in eligible]
    return matches[0] if len(matches) == 1 else None


def copy_tree(source, target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build") if source == ROOT else None)


BUILD_ERROR = re.compile(r"%Error: Exiting due to|^%Error-[A-Z]+:|\.(cpp|h):\d+:\d+: error:", re.M)


def run_make(tree, test, timeout, log):
    command = ["make", "-C", str(tree), *shlex.split(test), "BUILD=build"]
    environment = dict(os.environ)
    # Verilator recompiles every object of a testbench after any RTL change,
    # so ccache, where installed, saves the runtime library and unchanged files.
    if shutil.which("ccache"):
        command.append("OBJCACHE=ccache")
        environment.update(CCACHE_DIR=str(WORK / "ccache"), CCACHE_BASEDIR=str(WORK),
                           CCACHE_NOHASHDIR="1",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime")
    began = time.monotonic()
    # The run gets its own process group, so a timeout also stops the
    # simulator and the compilers that make started.
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", env=environment,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        status = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        status = None
    log.write_text(output)
    return status, output, time.monotonic() - began


def prepare_reference(test, timeout):
    """Run the unmutated test once. Mutant trees start from its build, so only changed RTL rebuilds."""
    tree = WORK / "ref" / re.sub(r"\W+", "_", test).strip("_")
    for seed in (True, False):
        copy_tree(ROOT, tree)
        # Verilator 5.052 does not create the parents of its -Mdir, and not every
        # make fragment does, so the folders are made ahead from a dry run.
        plan = subprocess.run(["make", "-n", "-C", str(tree), *shlex.split(test), "BUILD=build"],
                              capture_output=True, text=True).stdout
        for folder in sorted(set(re.findall(r"-{1,2}Mdir\s+(build/[^/\s]+)\S*", plan))):
            # A current build of the main tree (make test) saves rebuilding the reference
            if seed and (ROOT / folder).is_dir():
                shutil.copytree(ROOT / folder, tree / folder, symlinks=True, dirs_exist_ok=True)
        for folder in re.findall(r"-{1,2}Mdir\s+(\S+)", plan):
            (tree / folder).mkdir(parents=True, exist_ok=True)
        status, _, seconds = run_make(tree, test, timeout, tree.with_suffix(".log"))
        if status == 0:
            break
    return tree, status, seconds


def run_mutant(row, reference, timeout):
    tree = WORK / row["id"]
    copy_tree(reference, tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines, path)
    if index is None:
        return "gone", 0.0
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    status, output, seconds = run_make(tree, row["test"], timeout, WORK / f"{row['id']}.log")
    if status is None:
        verdict = "timeout"
    elif BUILD_ERROR.search(output):
        verdict = "nobuild"
    else:
        verdict = "survived" if status == 0 else "killed"
    shutil.rmtree(tree, ignore_errors=True)
    # A claim of equivalence is proved again on every run
    if verdict == "survived" and row["disposition"].startswith("equivalent:"):
        began = time.monotonic()
        if prove_equivalent(row, jobs=1) == "proved":
            verdict = "equivalent"
        seconds += time.monotonic() - began
    return verdict, seconds


def core_files(root, listing=None):
    names = []
    for text in (ROOT / (listing or CORE)).read_text().splitlines():
        text = text.split("#")[0].strip()
        if text.startswith("-f "):
            names += core_files(root, text[3:].strip())
        elif text:
            names.append(str(root / text))
    return names


def prove_equivalent(row, jobs=2):
    """Run eqy on the mutated module against the original, both read with slang."""
    folder = WORK / f"{row['id']}-eqy"
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "rtl").mkdir(parents=True)
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = locate(row, lines, ROOT / row["file"])
    if index is None:
        return "gone"
    top = re.search(r"^module\s+(\w+)", "".join(lines), re.M)
    if top is None:
        return "nomodule"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutated = folder / row["file"]
    mutated.parent.mkdir(parents=True, exist_ok=True)
    mutated.write_text("".join(lines))
    gold = core_files(ROOT)
    gate = [str(mutated) if name == str(ROOT / row["file"]) else name for name in gold]
    read = "read_slang -D SYNTHESIS --ignore-assertions --top {top} {files}\nprep -top {top}\n"
    design = ("[gold]\n" + read.format(top=top.group(1), files=" ".join(gold))
              + "[gate]\n" + read.format(top=top.group(1), files=" ".join(gate)))
    strategy = "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n"
    # One merged partition is much faster. The partitioner of this eqy crashes
    # on some modules when asked to merge, so those fall back to the default.
    for partition in ("[partition *]\nmerge *\n", ""):
        (folder / "proof.eqy").write_text(design + partition + strategy)
        try:
            result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "work", "proof.eqy"],
                                    cwd=folder, capture_output=True, text=True, timeout=900)
        except subprocess.TimeoutExpired:
            return "unproved"
        (folder / "eqy.log").write_text(result.stdout + result.stderr)
        if "Failed to partition design" not in result.stdout + result.stderr:
            break
    return "proved" if result.returncode == 0 else "unproved"


def run(units, jobs, timeout):
    WORK.mkdir(parents=True, exist_ok=True)
    rows = [row for row in live_rows() if row["unit"] in units]
    for row in rows:
        (WORK / f"{row['id']}.result").unlink(missing_ok=True)
    references = {}
    failed = False
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(lambda test: prepare_reference(test, timeout), tests)
        for test, (tree, status, seconds) in zip(tests, results):
            print(f"reference {test}: {'passed' if status == 0 else 'FAILED'} in {seconds:.1f} s")
            if status == 0:
                references[test] = (tree, max(timeout, 4 * seconds))
            failed |= status != 0
    runnable = [row for row in rows if row["test"] in references]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_mutant, row, *references[row["test"]]): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, seconds = future.result()
            print(f"{row['id']} {row['unit']:9s} {verdict:8s} {seconds:6.1f} s")
            (WORK / f"{row['id']}.result").write_text(f"{verdict}\t{seconds:.1f}\n")
    return 1 if failed else 0


def summary(units):
    rows = [row for row in live_rows() if row["unit"] in units]
    counts = {}
    problems = []
    waived = 0
    print(f"{'id':4s} {'unit':9s} {'class':8s} {'operator':16s} {'result':8s} {'time':>7s}  location")
    for row in rows:
        result = WORK / f"{row['id']}.result"
        verdict, seconds = result.read_text().split() if result.is_file() else ("notrun", "-")
        counts[verdict] = counts.get(verdict, 0) + 1
        note = row["disposition"]
        waived += note.startswith("waived:")
        if verdict in ("survived", "timeout") and not note.startswith("waived:"):
            problems.append(f"{row['id']} {verdict} without a new test or a proof of equivalence")
        if verdict == "notrun":
            problems.append(f"{row['id']} was not run")
        if verdict in ("nobuild", "gone"):
            problems.append(f"{row['id']} is {verdict}: mark it removed with that reason and draw again")
        print(f"{row['id']:4s} {row['unit']:9s} {row['class']:8s} {row['operator']:16s} "
              f"{verdict:8s} {seconds:>7s}  {row['file']}:{row['line']} {note}")
    if waived > MAX_WAIVED:
        problems.append(f"{waived} rows waived, at most {MAX_WAIVED} allowed")
    print("totals: " + ", ".join(f"{verdict} {count}" for verdict, count in sorted(counts.items())))
    if len(rows) != LIVE_ROWS and set(units) == set(UNIT_TESTS):
        problems.append(f"{len(rows)} live rows, the table must hold {LIVE_ROWS}")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


def main():
    global TABLE, WORK, PREFIX, UNIT_TESTS, CORE
    parser = argparse.ArgumentParser(description="Draw and run one-line RTL mutants.")
    parser.add_argument("action", choices=["draw", "run", "summary", "candidates", "prove", "stale"])
    parser.add_argument("--block", choices=sorted(BLOCKS), default="tracker")
    parser.add_argument("--id", help="row to prove equivalent")
    parser.add_argument("--unit", action="append",
                        choices=sorted({unit for block in BLOCKS.values() for unit in block["units"]}))
    parser.add_argument("--file", action="append", help="draw only from these files")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=300.0, help="wall-clock seconds per run")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    TABLE, PREFIX, UNIT_TESTS = ROOT / block["table"], block["prefix"], block["units"]
    CORE = block["core"]
    WORK = BUILD_ROOT / block["work"]
    if args.unit and set(args.unit) - set(UNIT_TESTS):
        sys.exit(f"units {sorted(set(args.unit) - set(UNIT_TESTS))} are not of block {args.block}")
    drawn = sorted({row["unit"] for row in live_rows()})
    units = args.unit or drawn
    if args.action == "draw":
        for unit in units:
            draw(unit, args.file)
    elif args.action == "candidates":
        for unit in units:
            datapath = UNIT_TESTS[unit].get("datapath", [])
            for name in UNIT_TESTS[unit]["files"]:
                for number, text, klass in eligible_lines(ROOT / name, name in datapath):
                    print(f"{klass:8s} {name}:{number}: {text}")
                    for operator, new in mutations(split_comment(text)[0]):
                        print(f"    {operator:16s} {new}")
    elif args.action == "stale":
        for row in live_rows():
            path = ROOT / row["file"]
            lines = path.read_text().splitlines() if path.is_file() else []
            if row["unit"] in units and locate(row, lines, path) is None:
                print(f"{row['id']} {row['file']}:{row['line']} line gone: {row['old'].strip()}")
    elif args.action == "prove":
        row = next(row for row in live_rows() if row["id"] == args.id)
        print(f"{row['id']} equivalence {prove_equivalent(row, args.jobs)}")
    elif args.action == "run":
        missing = [unit for unit in units if unit not in drawn]
        if missing:
            sys.exit(f"no rows drawn for {', '.join(missing)}")
        sys.exit(run(units, args.jobs, args.timeout))
    else:
        sys.exit(summary(units))


if __name__ == "__main__":
    main()
