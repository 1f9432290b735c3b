#!/usr/bin/env python3
import json
import pathlib
import re
import sys

PATH_COUNT = 20
FLOP_RAM_BITS = 4096

work = pathlib.Path(sys.argv[1])
stat = work / "reports/ihp-sg13g2/ovf/base/synth_stat.txt"
sta = work / "prelayout_sta.log"
memories = work / "results/ihp-sg13g2/ovf/base/mem.json"
for path in (stat, sta, memories):
    if not path.is_file():
        sys.exit(f"missing report: {path}")

# A hierarchical run ends its statistics with the totals of the whole design
stat_text = stat.read_text().split("=== design hierarchy ===")[-1]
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

# WORST PATHS
# Depth counts the cells between the launching and the capturing flop, the
# buffers that synthesis inserted included.
CELL = re.compile(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)/(\S+)\s+\((\w+)\)")
print(f"\n{'slack':>8s} {'depth':>5s} {'buffers':>7s}  start -> end")
for block in sta_text.split("Startpoint: ")[1:PATH_COUNT + 1]:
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
    print(f"{slack:>8s} {len(cells):5d} {buffers:7d}  {start} -> {end}")
