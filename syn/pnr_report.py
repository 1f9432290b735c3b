#!/usr/bin/env python3
import json
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
SLACK = re.compile(r"^slack (\w+) (setup|hold) worst (-?[\d.]+|inf) total (-?[\d.]+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")


class Missing(Exception):
    pass


def fail(message):
    raise Missing(message)


def read_json(path, keys):
    if not path.is_file():
        fail(f"missing report: {path}")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        fail(f"{path}: missing {', '.join(missing)}")
    return data


def unit_figures(work):
    logs = work / "logs/ihp-sg13g2/ovf/base"
    reports = work / "reports/ihp-sg13g2/ovf/base"
    finish = read_json(logs / "6_report.json", ("finish__design__instance__count__stdcell",
                                                 "finish__design__instance__area",
                                                 "finish__design__instance__utilization"))
    route = read_json(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    figures = {
        "cells": finish["finish__design__instance__count__stdcell"],
        "area": finish["finish__design__instance__area"],
        "util": 100.0 * finish["finish__design__instance__utilization"],
        "drc": route["detailedroute__route__drc_errors"],
    }

    # Corner slacks and routed nets from syn/pnr_sta.tcl
    corners = reports / "6_corners.rpt"
    if not corners.is_file():
        fail(f"missing report: {corners}")
    for line in corners.read_text().splitlines():
        slack = SLACK.match(line)
        nets = NETS.match(line)
        if slack:
            corner, check, worst, total = slack.groups()
            figures[f"{corner} {check}"] = (float(worst), float(total))
        elif nets:
            figures["nets"], figures["unrouted"] = map(int, nets.groups())
        else:
            fail(f"{corners}: unparsed line: {line}")
    missing = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")
               if f"{corner} {check}" not in figures]
    if "nets" not in figures:
        missing.append("nets")
    if missing:
        fail(f"{corners}: missing {', '.join(missing)}")
    return figures


root = pathlib.Path(sys.argv[1])
units = sys.argv[2:]
header = f"{'unit':12s} {'cells':>7s} {'area um2':>10s} {'util':>5s} {'nets':>6s} {'drc':>4s}"
for corner in CORNERS:
    header += f"  {corner + ' setup worst/tns':>22s}  {corner + ' hold worst/tns':>21s}"
print(header)

errors = []
for unit in units:
    try:
        figures = unit_figures(root / unit)
    except Missing as missing:
        print(f"{unit:12s} no result")
        errors.append(f"{unit}: {missing} (flow log {root / unit / 'flow.log'})")
        continue
    line = (f"{unit:12s} {figures['cells']:7d} {figures['area']:10.0f} {figures['util']:4.1f}%"
            f" {figures['nets']:6d} {figures['drc']:4d}")
    for corner in CORNERS:
        for check, width in (("setup", 22), ("hold", 21)):
            worst, total = figures[f"{corner} {check}"]
            line += f"  {f'{worst:.3f}/{total:.3f}':>{width}s}"
            if worst < 0 or total < 0:
                errors.append(f"{unit}: negative {corner} {check} slack {worst:.4f} ns")
    print(line)
    if figures["unrouted"]:
        errors.append(f"{unit}: {figures['unrouted']} unrouted nets")
    if figures["drc"]:
        errors.append(f"{unit}: {figures['drc']} routing DRC violations")

if errors:
    sys.exit("pnr_report: " + "\npnr_report: ".join(errors))
