#!/usr/bin/env python3
"""Summarize step logs of the step probe against the plan's step budgets."""
import collections
import sys



def main(paths):
    cycles = collections.defaultdict(list)
    proposals = 0
    for path in paths:
        with open(path) as log:
            for line in log:
                fields = line.split()
                if not fields or fields[0] != "STEP":
                    continue
                if len(fields) != 7:
                    sys.exit(f"unparsed step line in {path}: {line.strip()}")
                kind, _client, count, matched, more, made = fields[1:]
                count = int(count)
                if kind == "StepAssoc":
                    proposals += int(made)
                if kind == "StepGate":
                    # a step that stopped at the candidate limit handled a full 32
                    key = "StepGate" if more == "1" else "StepGateShort"
                elif kind == "StepUpdate":
                    key = "StepUpdate" if matched == "1" else "StepUpdateMiss"
                else:
                    key = kind
                cycles[key].append(count)
    if not cycles:
        sys.exit("no step lines found")
    rows = [
        ("StepSetup", "SETUP", 150),
        ("StepPredict", "PREDICT", 240),
        ("StepGate", "GATE, 32 candidates", 90),
        ("StepGateShort", "GATE, fewer candidates", 90),
        ("StepAssoc", "ASSOC, whole step", 200),
        ("StepUpdate", "UPDATE, hit", 240),
        ("StepUpdateMiss", "UPDATE, miss", 40),
        ("StepBirth", "BIRTH", 50),
    ]
    print(f"{'step':24s} {'count':>7s} {'max':>6s} {'mean':>8s} {'budget':>7s}  result")
    for key, name, budget in rows:
        values = cycles.get(key, [])
        if not values:
            print(f"{name:24s} {0:7d} {'-':>6s} {'-':>8s} {budget:7d}  not seen")
            continue
        worst = max(values)
        mean = sum(values) / len(values)
        verdict = "within" if worst <= budget else "OVER"
        print(f"{name:24s} {len(values):7d} {worst:6d} {mean:8.1f} {budget:7d}  {verdict}")
    assoc = cycles.get("StepAssoc", [])
    if proposals:
        rate = sum(assoc) / proposals
        verdict = "within" if rate <= 3 else "OVER"
        print(f"{'ASSOC, per proposal':24s} {proposals:7d} {'-':>6s} {rate:8.2f} {3:7d}  {verdict}")


if __name__ == "__main__":
    main(sys.argv[1:])
