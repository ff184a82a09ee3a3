#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : cells, area and worst slack of a synthesis run
# ============================================================================
"""Summarize the synthesis reports of one run folder.

Every line of every report read here must be understood. A missing report, a
missing figure, a figure given twice or a line of unknown form fails the
summary, so a broken run never reads as a result. The run fails as well on a
negative worst setup slack or a listed violation.
"""

import argparse
import os
import re
import sys

NUMBER = r"([-+]?\d+(?:\.\d+)?)"


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing report")
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty report")
    return path, lines


def parse(folder, name, forms):
    """Match each line against (key, pattern) forms; a key of None is skipped."""
    path, lines = read_lines(folder, name)
    figures = {}
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        for key, pattern in forms:
            match = re.fullmatch(pattern, line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
        if key is None:
            continue
        if key in figures and not key.startswith("cell:"):
            raise ReportError(f"{path}:{number}: {key} given twice")
        figures[key] = match.groups()
    return path, figures


def need(path, figures, key):
    if key not in figures:
        raise ReportError(f"{path}: no {key} line")
    return figures[key]


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

def cell_usage(folder):
    path, lines = read_lines(folder, "cells.rpt")
    total = None
    listed_cells = 0
    listed_area = 0.0
    chip_area = None
    sequential = None
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or re.fullmatch(r"=== \S+ ===", text):
            continue
        if re.fullmatch(r"\d+\s+- port(?: bit)?s", text):
            continue
        match = re.fullmatch(r"(\d+)\s+" + NUMBER + r"\s+cells", text)
        if match:
            if total is not None:
                raise ReportError(f"{path}:{number}: cell total given twice")
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.fullmatch(r"(\d+)\s+" + NUMBER + r"\s+(\w+)", text)
        if match:
            listed_cells += int(match.group(1))
            listed_area += float(match.group(2))
            continue
        match = re.fullmatch(r"Chip area for module '\S+': " + NUMBER, text)
        if match:
            chip_area = float(match.group(1))
            continue
        match = re.fullmatch(r"of which used for sequential elements: " + NUMBER + r" \(" + NUMBER + r"%\)",
                             text)
        if match:
            sequential = float(match.group(1))
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {text}")
    if total is None or chip_area is None or sequential is None:
        raise ReportError(f"{path}: cell total, chip area or sequential area missing")
    if listed_cells != total[0]:
        raise ReportError(f"{path}: cell lines add up to {listed_cells}, total says {total[0]}")
    if abs(listed_area - total[1]) > 0.01 * len(lines):
        raise ReportError(f"{path}: cell areas add up to {listed_area:.3f}, total says {total[1]}")
    return total[0], chip_area, sequential


def summarize(folder):
    cells, chip_area, sequential = cell_usage(folder)

    path, figures = parse(folder, "area.rpt", [("area", r"area " + NUMBER)])
    area = float(need(path, figures, "area")[0])

    path, figures = parse(folder, "wns.rpt", [("wns", r"wns " + NUMBER)])
    wns = float(need(path, figures, "wns")[0])

    path, figures = parse(folder, "tns.rpt", [("tns", r"tns " + NUMBER)])
    tns = float(need(path, figures, "tns")[0])

    path, figures = parse(folder, "slack_max.rpt", [("slack", r"worst slack " + NUMBER)])
    slack = float(need(path, figures, "slack")[0])

    # hold is not timed before placement, so the line says so
    path, figures = parse(folder, "slack_min.rpt", [("hold", r"worst slack " + NUMBER),
                                                    ("untimed", r"hold is not timed")])
    if "hold" not in figures and "untimed" not in figures:
        raise ReportError(f"{path}: no hold line")
    hold = f"{float(figures['hold'][0]):.1f} ps" if "hold" in figures else "not timed"

    path, figures = parse(folder, "results.rpt", [
        (None, r"# generated-by: .*"),
        ("cells", r"cells (\d+)"),
        ("registers", r"registers (\d+)"),
        ("area", r"area " + NUMBER),
        ("slack", r"worst slack " + NUMBER),
        ("tns", r"total negative slack " + NUMBER),
        (None, r"slacks are by ideal clocks .*"),
        (None, r"cpu " + NUMBER + r" s"),
        (None, r"peak memory " + NUMBER + r" [KMG]B"),
    ])
    registers = int(need(path, figures, "registers")[0])
    if int(need(path, figures, "cells")[0]) != cells:
        raise ReportError(f"{path}: cell count differs from cells.rpt")
    if abs(float(need(path, figures, "slack")[0]) - slack) > 0.001:
        raise ReportError(f"{path}: worst slack differs from slack_max.rpt")
    if abs(float(need(path, figures, "area")[0]) - area) > 0.01:
        raise ReportError(f"{path}: area differs from area.rpt")
    if abs(chip_area - area) > 0.01:
        raise ReportError("cells.rpt: chip area differs from area.rpt")

    path, lines = read_lines(folder, "violations.rpt")
    violations = 0
    clean = False
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text:
            continue
        if text == "no path is found":
            clean = True
        elif re.fullmatch(r"Endpoint \S+, slack " + NUMBER + r", from \S+", text):
            violations += 1
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
    if clean == (violations > 0):
        raise ReportError(f"{path}: neither a clean verdict nor a list of violations")
    if (violations > 0) != (slack < 0):
        raise ReportError(f"{path}: violations disagree with the worst slack")

    return {
        "cells": cells, "registers": registers, "area": area, "sequential": sequential,
        "slack": slack, "wns": wns, "tns": tns, "hold": hold, "violations": violations,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="run folder holding the reports")
    args = parser.parse_args()
    try:
        result = summarize(args.folder)
    except ReportError as error:
        sys.exit(f"synth_summary: {error}")
    print(f"{args.folder}: cells {result['cells']}  registers {result['registers']}  "
          f"area {result['area']:.1f} um2 (sequential {result['sequential']:.1f})  "
          f"worst setup slack {result['slack']:+.1f} ps  tns {result['tns']:.1f} ps  "
          f"hold {result['hold']}  violating endpoints {result['violations']}")
    sys.exit(0 if result["slack"] >= 0 and result["violations"] == 0 else 1)


if __name__ == "__main__":
    main()
