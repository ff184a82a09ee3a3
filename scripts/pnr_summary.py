#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : figures and verdict of the layout run
# ============================================================================
"""Print the figures of one layout run and fail unless every check passed.

The flow's reports, the equivalence verdict and the gate-level log are read
as written. A missing file, a missing section or a line that is not
understood fails the summary, so a broken run never reads as a pass.
"""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
SECTION = re.compile(r"^== (setup|hold|routing)(?: (\S+))?$")
COUNT = re.compile(r"^(signal nets|unrouted nets) (\d+)$")
TABLE_LINES = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")

DRC_HEAD = re.compile(r"^violation type:")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox|congestion information:|comment:)")


class SummaryError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise SummaryError(f"{path}: missing")
    with open(path) as handle:
        return handle.read()


# ----------------------------------------------------------------------------
# Flow reports
# ----------------------------------------------------------------------------

def read_corners(path):
    slack = {}
    counts = {}
    section = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.rstrip()
        if not line or TABLE_LINES.match(line.strip()) or GROUP.match(line):
            continue
        match = SECTION.match(line)
        if match:
            section = (match.group(1), match.group(2))
            if match.group(1) != "routing" and match.group(2) not in CORNERS:
                raise SummaryError(f"{path}:{number}: unknown corner {match.group(2)}")
            continue
        match = ENDPOINT.match(line)
        if match and section and section[0] in CHECKS:
            value = float(match.group(5))
            slack[section] = min(value, slack.get(section, value))
            continue
        match = COUNT.match(line)
        if match and section == ("routing", None):
            counts[match.group(1)] = int(match.group(2))
            continue
        raise SummaryError(f"{path}:{number}: cannot read: {line}")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise SummaryError(f"{path}: no {check} path at corner {corner}")
    for name in ("signal nets", "unrouted nets"):
        if name not in counts:
            raise SummaryError(f"{path}: no count of {name}")
    return slack, counts


def read_drc(path):
    violations = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        if DRC_HEAD.match(line):
            violations += 1
        elif not DRC_DETAIL.match(line):
            raise SummaryError(f"{path}:{number}: cannot read: {line}")
    return violations


def read_metrics(path):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise SummaryError(f"{path}: {error}")
    names = {
        "cells": "finish__design__instance__count__stdcell",
        "taps": "finish__design__instance__count__class:tap_cell",
        "area": "finish__design__instance__area__stdcell",
        "tap_area": "finish__design__instance__area__class:tap_cell",
        "core": "finish__design__core__area",
        "utilization": "finish__design__instance__utilization",
    }
    figures = {}
    for key, name in names.items():
        if name not in metrics:
            raise SummaryError(f"{path}: no {name}")
        figures[key] = float(metrics[name])
    return figures


# ----------------------------------------------------------------------------
# Equivalence and gate-level results
# ----------------------------------------------------------------------------

def read_exit_code(path):
    text = read_text(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise SummaryError(f"{path}: cannot read the exit code: {text!r}")
    return int(text)


def read_gate_log(path):
    text = read_text(path)
    verdict = re.search(r"^(PASS|FAIL): test (\S+) build (\S+) seed (\S+) .* errors (\d+) cycles (\d+)$",
                        text, re.M)
    if not verdict:
        raise SummaryError(f"{path}: no test verdict")
    known = re.search(r"^control outputs known: (\d+) of (\d+) cycles from reset on$", text, re.M)
    if not known:
        raise SummaryError(f"{path}: no count of known control outputs")
    return {
        "passed": verdict.group(1) == "PASS",
        "test": verdict.group(2),
        "build": verdict.group(3),
        "seed": verdict.group(4),
        "errors": int(verdict.group(5)),
        "known": int(known.group(1)),
        "cycles": int(known.group(2)),
    }


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, help="the flow's report folder")
    parser.add_argument("--logs", required=True, help="the flow's log folder")
    parser.add_argument("--equiv", required=True, help="exit code of the equivalence check")
    parser.add_argument("--gate", required=True, help="folder of the gate-level run")
    args = parser.parse_args()

    failures = []
    try:
        slack, counts = read_corners(os.path.join(args.reports, "6_corners.rpt"))
        drc = read_drc(os.path.join(args.reports, "6_drc.rpt"))
        figures = read_metrics(os.path.join(args.logs, "6_report.json"))
        equiv = read_exit_code(args.equiv)
        gate_code = read_exit_code(os.path.join(args.gate, "exit_code"))
        gate = read_gate_log(os.path.join(args.gate, "gate.log"))
    except SummaryError as error:
        sys.exit(f"layout summary: {error}")

    cells = int(figures["cells"] - figures["taps"])
    area = figures["area"] - figures["tap_area"]
    print(f"cells              {cells} after routing (fill and tap cells left out)")
    print(f"area               {area:.1f} um2 in a core of {figures['core']:.1f} um2 "
          f"({100 * figures['utilization']:.1f} % with taps)")
    for check in CHECKS:
        line = "   ".join(f"{corner} {slack[(check, corner)]:+.2f} ps" for corner in CORNERS)
        print(f"worst {check:<5} slack  {line}")
        for corner in CORNERS:
            if slack[(check, corner)] < 0:
                failures.append(f"negative {check} slack at {corner}")
    print(f"nets               {counts['signal nets']} signal nets, {counts['unrouted nets']} without wires")
    if counts["unrouted nets"] != 0:
        failures.append("nets without wires")
    print(f"DRC                {drc} violations")
    if drc != 0:
        failures.append("DRC violations")
    print(f"equivalence        exit {equiv}, {'proved' if equiv == 0 else 'not proved'}")
    if equiv != 0:
        failures.append("routed netlist not proved equal to the RTL")
    gate_ok = gate["passed"] and gate_code == 0 and gate["cycles"] > 0 and gate["known"] == gate["cycles"]
    print(f"gate level         {'PASS' if gate['passed'] else 'FAIL'} {gate['test']} on {gate['build']} "
          f"(seed {gate['seed']}, {gate['errors']} errors, exit {gate_code}), control outputs known "
          f"in {gate['known']} of {gate['cycles']} cycles from reset")
    if not gate_ok:
        failures.append("gate-level test")

    for failure in failures:
        print(f"FAIL: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
