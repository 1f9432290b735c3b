#!/usr/bin/env python3
import json
import pathlib
import re
import sys

PATH_COUNT = 20
FLOP_RAM_BITS = 4096
RDP_CELL_TARGET = 100000
TOP = sys.argv[2] if len(sys.argv) > 2 else "ovf_top"

# Units by module name. Common blocks count to the unit that instantiates
# them, and the top level's own glue counts with the memories.
TRACKER_UNITS = [
    ("host interface", ("ovf_apb_regs", "ovf_client_queue", "ovf_axi_")),
    ("frame control", ("ovf_frame_", "ovf_det_store")),
    ("scheduler", ("ovf_sched",)),
    ("partition guard", ("ovf_part_guard",)),
    ("matrix engine", ("ovf_mx_engine", "ovf_useq", "ovf_lane", "ovf_fma", "ovf_ucode_rom")),
    ("measurement unit", ("ovf_meas",)),
    ("gating and association", ("ovf_gate",)),
    ("track manager", ("ovf_track_",)),
    ("memories and common", ("ovf_sram_", "RM_IHPSG13", "ovf_top")),
]
RDP_UNITS = [
    ("host interface", ("ovf_rdp_regs", "ovf_rdp_queue")),
    ("AXI manager", ("ovf_rdp_axi",)),
    ("sequencer", ("ovf_rdp_seq", "ovf_rdp_check", "ovf_rdp_addr")),
    ("corner turn", ("ovf_rdp_tile",)),
    ("window and FFT", ("ovf_rdp_window", "ovf_rdp_fft")),
    ("integrator", ("ovf_rdp_integ",)),
    ("CFAR", ("ovf_rdp_cfar", "ovf_rdp_records")),
    ("memories and common", ("ovf_sram_", "RM_IHPSG13", "ovf_rdp_top")),
]
RDP = TOP.startswith("ovf_rdp")
UNITS = RDP_UNITS if RDP else TRACKER_UNITS
UNIT_NAMES = [name for name, _ in UNITS]
MEMORIES = "memories and common"


def unit_of(module):
    base = module.lstrip("\\").split("$")[0]
    for name, prefixes in UNITS:
        if base == TOP or base.startswith(prefixes):
            return MEMORIES if base == TOP else name
    return None


work = pathlib.Path(sys.argv[1])
stat = work / "reports/ihp-sg13g2/ovf/base/synth_stat.txt"
sta = work / "prelayout_sta.log"
memories = work / "results/ihp-sg13g2/ovf/base/mem.json"
for path in (stat, sta, memories):
    if not path.is_file():
        sys.exit(f"missing report: {path}")

stat_full = stat.read_text()
if "=== design hierarchy ===" not in stat_full:
    sys.exit("unparsed sections: design hierarchy")
module_text, stat_text = stat_full.split("=== design hierarchy ===", 1)
sta_text = sta.read_text()
figures = {
    "cells": re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat_text, re.M),
    "area_um2": re.search(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", stat_text),
    "worst_slack_ns": re.search(r"^worst slack max (-?[\d.]+)", sta_text, re.M),
    "tns_ns": re.search(r"^tns max (-?[\d.]+)", sta_text, re.M),
    "failing_endpoints": re.search(r"^failing endpoints (\d+)", sta_text, re.M),
}
missing = [name for name, match in figures.items() if match is None]
if "SECTION paths" not in sta_text:
    missing.append("paths")
if missing:
    sys.exit(f"unparsed sections: {', '.join(missing)}")

# Constant tables may exceed the flop limit, arrays with a write port may not
flop_rams = []
for module in json.loads(memories.read_text())["modules"].values():
    for name, cell in module["cells"].items():
        if cell["type"].startswith("$mem"):
            values = {key: int(value, 2) for key, value in cell["parameters"].items()
                      if key in ("SIZE", "WIDTH", "WR_PORTS")}
            if values["WR_PORTS"] and values["SIZE"] * values["WIDTH"] > FLOP_RAM_BITS:
                flop_rams.append(f"{name} {values['SIZE']} x {values['WIDTH']}")
if flop_rams:
    sys.exit("arrays with a write port above the flop limit: " + ", ".join(flop_rams))

macros = {}
for count, name in re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?(RM_IHPSG13_\w+)\s*$", stat_text, re.M):
    macros[name] = macros.get(name, 0) + int(count)

for name, match in figures.items():
    print(f"{name:18s} {match.group(1)}")
print(f"{'macros':18s} {sum(macros.values())}")
for name, count in sorted(macros.items()):
    print(f"  {count:4d} {name}")

# Size target of the range-Doppler engine, in cells beside its macros
if RDP:
    logic_cells = int(figures["cells"].group(1)) - sum(macros.values())
    print(f"{'logic_cells':18s} {logic_cells} (target under {RDP_CELL_TARGET})")

# MODULES
# Each module section lists its own cells by type, then its submodules.
SECTION = re.compile(r"^=== (\S+) ===\s*$", re.M)
TYPE_LINE = re.compile(r"^\s*(\d+)\s+\S+\s{3}(\S+)\s*$")
SUB_LINE = re.compile(r"^\s*(\d+)\s+-\s{3}(\S+)\s*$")
local = {}
macro_cells = {}
children = {}
parts = SECTION.split(module_text)
for module, body in zip(parts[1::2], parts[2::2]):
    # A build wrapper holds a submodule and no cells of its own
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", body, re.M)
    wrapper = re.search(r"^\s*1\s+-\s+submodules\s*$", body, re.M)
    if cells is None and wrapper is None:
        sys.exit(f"unparsed sections: cells of {module}")
    local[module] = int(cells.group(1)) if cells else 0
    macro_cells[module] = 0
    children[module] = []
    in_subs = False
    for line in body.splitlines():
        if re.match(r"^\s*\d+\s+-\s+submodules\s*$", line):
            in_subs = True
            continue
        sub = SUB_LINE.match(line)
        if in_subs and sub:
            children[module].append((sub.group(2), int(sub.group(1))))
            continue
        cell = TYPE_LINE.match(line)
        if cell and cell.group(2).startswith("RM_IHPSG13"):
            macro_cells[module] += int(cell.group(1))
if TOP not in local:
    sys.exit(f"unparsed sections: module {TOP}")

# Every kept module counted once per instance, in the unit of its nearest
# ancestor that belongs to one
units = {name: 0 for name in UNIT_NAMES}
instance_unit = {}


def walk(module, path, parent_unit, copies):
    unit = unit_of(module) or parent_unit
    instance_unit[path] = unit
    units[unit] += copies * (local[module] - macro_cells[module])
    units[MEMORIES] += copies * macro_cells[module]
    for child, count in children[module]:
        if child not in local:
            sys.exit(f"unparsed sections: module {child}")
        child_path = child.split("$", 1)[1] if "$" in child else f"{path}.{child}"
        walk(child, child_path, unit, copies * count)


walk(TOP, TOP, None, 1)
total = sum(units.values())
if total != int(figures["cells"].group(1)):
    sys.exit(f"unit cells add up to {total}, the design has {figures['cells'].group(1)}")
empty = [name for name, count in units.items() if count == 0]
if empty:
    sys.exit(f"no cells found for: {', '.join(empty)}")

print(f"\n{'unit':24s} {'cells':>9s} {'share':>6s}")
for name in UNIT_NAMES:
    print(f"{name:24s} {units[name]:9d} {100.0 * units[name] / total:5.1f}%")
print(f"{'total':24s} {total:9d}")


# WORST PATHS
# Depth counts the cells between the launching and the capturing flop, the
# buffers that synthesis inserted included. A pin belongs to the deepest
# kept instance whose path starts its name.
def pin_unit(pin):
    name = TOP + "." + pin.replace("\\", "").replace("/", ".")
    best = ""
    for path in instance_unit:
        if name.startswith(path + ".") and len(path) > len(best):
            best = path
    return instance_unit[best] if best else MEMORIES


CELL = re.compile(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)/(\S+)\s+\((\w+)\)")
paths = []
for block in sta_text.split("SECTION paths", 1)[1].split("Startpoint: ")[1:PATH_COUNT + 1]:
    start = block.split()[0]
    end = re.search(r"^Endpoint: (\S+)", block, re.M).group(1)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack", block, re.M).group(1)
    arrival = block.split("data arrival time")[0]
    cells = [match for match in map(CELL.match, arrival.splitlines()) if match]
    if cells and cells[-1].group(1) == end.split("/")[0]:
        cells = cells[:-1]
    if cells and cells[0].group(1) == start.split("/")[0]:
        cells = cells[1:]
    buffers = sum("_buf_" in match.group(3) for match in cells)
    paths.append((pin_unit(end), slack, len(cells), buffers, start, end))
if len(paths) < PATH_COUNT:
    sys.exit(f"unparsed sections: {PATH_COUNT} worst paths, found {len(paths)}")

# Units in the order of their worst path, paths by slack within a unit
order = []
for path in paths:
    if path[0] not in order:
        order.append(path[0])
print(f"\n{'slack':>8s} {'depth':>5s} {'buffers':>7s}  start -> end")
for unit in order:
    print(unit)
    for _, slack, depth, buffers, start, end in (path for path in paths if path[0] == unit):
        print(f"{slack:>8s} {depth:5d} {buffers:7d}  {start} -> {end}")

# SETUP TIMING
failures = []
if float(figures["worst_slack_ns"].group(1)) < 0:
    failures.append(f"worst slack {figures['worst_slack_ns'].group(1)} ns")
if float(figures["tns_ns"].group(1)) < 0:
    failures.append(f"TNS {figures['tns_ns'].group(1)} ns")
failing = int(figures["failing_endpoints"].group(1))
if failing > 0:
    failures.append(f"{failing} failing endpoint{'s' if failing > 1 else ''}")
if failures:
    sys.exit("setup timing fails: " + ", ".join(failures))
