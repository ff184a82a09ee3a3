#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : cells, area and worst slack of a synthesis run
# ============================================================================
"""Summarize the synthesis reports of one run folder.

A missing report or a line that cannot be read fails the summary, so a broken
run never reads as a result.
"""

import os
import re
import sys


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        sys.exit(f"{path}: missing report")
    with open(path) as handle:
        return handle.read()


def number(text, pattern, what):
    match = re.search(pattern, text, re.M)
    if not match:
        sys.exit(f"cannot read {what}")
    return float(match.group(1))


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "build/synth"
    cells_text = read(folder, "cells.rpt")
    area = number(read(folder, "area.rpt"), r"area\s+([-\d.]+)", "the design area")
    slack = number(read(folder, "slack_max.rpt"), r"worst slack\s+([-\d.]+)", "the worst setup slack")
    tns = number(read(folder, "tns.rpt"), r"tns\s+([-\d.]+)", "the total negative slack")
    cells = int(number(cells_text, r"^\s*(\d+)\s+[\d.]+\s+cells\s*$" , "the cell count")) \
        if re.search(r"cells\s*$", cells_text, re.M) else 0
    if cells == 0:
        sys.exit("cannot read the cell count")
    sequential = number(cells_text, r"sequential elements:\s+([\d.]+)", "the sequential area")
    print(f"cells {cells}  area {area:.1f} um2 (sequential {sequential:.1f})  "
          f"worst setup slack {slack:.1f} ps  total negative slack {tns:.1f} ps")
    sys.exit(0 if slack >= 0 else 1)


if __name__ == "__main__":
    main()
