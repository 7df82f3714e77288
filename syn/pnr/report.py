#!/usr/bin/env python3
"""Usage: syn/pnr/report.py RUN_FOLDER..."""
import glob
import json
import os
import re
import sys

STAGES = ["1_synth", "2_floorplan", "3_place", "4_cts", "5_route", "6_final"]
NUMBER = r"-?\d+(?:\.\d+)?"
PATTERNS = {
    "cells": re.compile(r"cells (\d+)$"),
    "macros": re.compile(r"macros (\d+)$"),
    "area": re.compile(rf"area ({NUMBER})$"),
    "utilization": re.compile(rf"utilization ({NUMBER})$"),
    "nets": re.compile(r"nets (\d+) routed (\d+)$"),
    "registers": re.compile(r"registers (\d+)$"),
    "hold_buffers": re.compile(r"hold_buffers (\d+)$"),
    "latency": re.compile(rf"latency (WC|BC) min ({NUMBER}) max ({NUMBER})$"),
    "corner": re.compile(rf"corner (WC|BC) (setup|hold) ({NUMBER}|INF|-INF)$"),
    "failing": re.compile(rf"failing (WC|BC) (setup|hold) slack ({NUMBER}) from (\S+) to (\S+)$"),
    "end": re.compile(r"end$"),
}


class ReportError(Exception):
    pass


def last_stage(base):
    done = [s for s in STAGES if os.path.isfile(os.path.join(base, f"{s}.odb"))]
    return done[-1] if done else "none"


def drc_count(reports, logs):
    """Violations left by the detailed router, from its own metrics."""
    path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    with open(path) as handle:
        metrics = json.load(handle)
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    count = int(metrics[key])
    drc = os.path.join(reports, "5_route_drc.rpt")
    listed = 0
    if os.path.isfile(drc):
        with open(drc) as handle:
            listed = sum(1 for line in handle if line.startswith("violation type"))
    if listed != count:
        raise ReportError(f"router metric says {count} violations, {drc} lists {listed}")
    return count


def read_unit(folder):
    flows = glob.glob(os.path.join(folder, "flow", "results", "asap7", "*", "base"))
    if len(flows) != 1:
        raise ReportError(f"no single flow result folder in {folder}")
    unit = flows[0].split(os.sep)[-2]
    base = os.path.join(folder, "flow")
    stage = last_stage(os.path.join(base, "results", "asap7", unit, "base"))
    if stage != "6_final":
        raise ReportError(f"{unit} unfinished, last finished stage {stage}")
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    signoff = os.path.join(reports, "6_yl2_signoff.rpt")
    if not os.path.isfile(signoff):
        raise ReportError(f"missing {signoff}")

    figures = {"unit": unit, "corner": {}, "latency": {}, "failing": []}
    with open(signoff) as handle:
        lines = [line.rstrip("\n") for line in handle]
    for number, line in enumerate(lines, 1):
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{signoff}:{number}: not understood: {line}")
        if key == "corner":
            figures["corner"][(match[1], match[2])] = match[3]
        elif key == "latency":
            figures["latency"][match[1]] = (float(match[2]), float(match[3]))
        elif key == "failing":
            figures["failing"].append(match.groups())
        elif key == "nets":
            figures["nets"] = int(match[1])
            figures["routed"] = int(match[2])
        elif key != "end":
            figures[key] = match[1]
    if not lines or lines[-1] != "end":
        raise ReportError(f"{signoff} is cut short")
    for key in ("cells", "macros", "area", "utilization", "nets", "registers"):
        if key not in figures:
            raise ReportError(f"{signoff} has no {key} line")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in figures["corner"]:
                raise ReportError(f"{signoff} has no {corner} {check} slack")
    if int(figures["registers"]) > 0:
        for corner in ("WC", "BC"):
            if corner not in figures["latency"]:
                raise ReportError(f"{signoff} has no {corner} clock latency")
    figures["drc"] = drc_count(reports, logs)
    return figures


def slack_ok(text):
    # a corner with no constrained path reports INF
    return text == "INF" or (text != "-INF" and float(text) >= 0)


def main(folders):
    if not folders:
        print(__doc__.strip())
        return 1
    failed = False
    columns = "unit cells macros area_um2 util_% nets routed drc wc_setup wc_hold bc_setup bc_hold result"
    print(" ".join(f"{name:>11}" for name in columns.split()))
    for folder in folders:
        try:
            unit = read_unit(folder)
        except (ReportError, OSError, ValueError) as error:
            print(f"FAIL {folder}: {error}")
            failed = True
            continue
        slacks = [unit["corner"][(c, k)] for c in ("WC", "BC") for k in ("setup", "hold")]
        latency = unit["latency"]
        good = (unit["routed"] == unit["nets"] and unit["drc"] == 0
                and all(slack_ok(slack) for slack in slacks))
        failed |= not good
        row = [unit["unit"], unit["cells"], unit["macros"], unit["area"], unit["utilization"],
               unit["nets"], unit["routed"], unit["drc"], *slacks, "PASS" if good else "FAIL"]
        print(" ".join(f"{str(value):>11}" for value in row))
        # runs made before the count was written have no hold buffer line
        buffers = unit.get("hold_buffers", "not recorded")
        if latency:
            print("  clock insertion delay (ps): "
                  + ", ".join(f"{corner} {low:.1f} to {high:.1f}"
                              for corner, (low, high) in sorted(latency.items(), reverse=True))
                  + f", hold buffers {buffers}")
        else:
            print(f"  no registers, so no clock insertion delay, hold buffers {buffers}")
        for corner, check, slack, start, end in unit["failing"]:
            print(f"  failing {corner} {check} {slack} ps from {start} to {end}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
