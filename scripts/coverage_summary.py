#!/usr/bin/env python3
# ============================================================================
# coverage_summary.py : RTL line, branch and cover-point figures
# ============================================================================
"""Report the line and branch coverage of rtl/ and the plan's cover points.

Reads Verilator coverage files merged over tests and builds. A point counts
once per source location, hit when any instance in any run hit it. Points
matched by the exclusion list are left out and counted apart; an exclusion
that matches no point is an error. Exits 1 when a figure lies below its
target, a cover point of the plan was missed or a file cannot be read.
"""

import argparse
import fnmatch
import json
import os
import re
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
COVER_NAME = re.compile(r"^(?:``)?([a-z0-9_]+)(?:``)?$")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

def read_points(paths, root):
    points = {}
    for path in paths:
        with open(path, errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                if line.startswith("#") or not line.strip():
                    continue
                match = RECORD.match(line)
                if not match:
                    sys.exit(f"{path}:{number}: unparsed coverage line")
                fields = dict(FIELD.findall(match.group(1)))
                if "f" not in fields or "t" not in fields:
                    sys.exit(f"{path}:{number}: coverage point without file or type")
                name = os.path.relpath(os.path.abspath(os.path.join(root, fields["f"])), root)
                key = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), fields["t"],
                       fields.get("o", ""))
                entry = points.setdefault(key, {"count": 0, "hier": fields.get("h", "")})
                entry["count"] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a selector and a reason")
            kind, _, value = words[1].partition(":")
            if kind not in ("checks", "function", "lines", "text"):
                sys.exit(f"{path}:{number}: unknown selector {words[1]}")
            rules.append({"files": words[0], "kind": kind, "value": value, "reason": words[2],
                          "where": f"{path}:{number}", "points": 0})
    return rules


def check_sections(lines):
    """Line numbers inside `ifndef SYNTHESIS or `ifdef FORMAL sections."""
    inside = set()
    stack = []
    for number, text in enumerate(lines, 1):
        words = text.split() + [""]
        if words[0] in ("`ifdef", "`ifndef"):
            own = (words[0], words[1]) in (("`ifndef", "SYNTHESIS"), ("`ifdef", "FORMAL"))
            flips = own or (words[0], words[1]) == ("`ifdef", "SYNTHESIS")
            stack.append([own, flips])
        elif words[0] == "`else" and stack:
            stack[-1][0] = stack[-1][1] and not stack[-1][0]
        elif words[0] == "`endif" and stack:
            stack.pop()
            inside.add(number)
        if any(own for own, _ in stack):
            inside.add(number)
    return inside


def function_bodies(lines):
    """Line numbers of each function, keyed by the function's name."""
    bodies = {}
    current = None
    for number, text in enumerate(lines, 1):
        match = re.match(r"^\s*function\b.*?(\w+)\s*\(", text)
        if match:
            current = bodies.setdefault(match.group(1), set())
        if current is not None:
            current.add(number)
        if re.match(r"^\s*endfunction\b", text):
            current = None
    return bodies


def excluded_by(rule, name, line, sources):
    if not fnmatch.fnmatch(name, rule["files"]):
        return False
    if rule["kind"] == "checks":
        return line in sources[name]["checks"]
    if rule["kind"] == "function":
        return any(re.fullmatch(rule["value"], function) and line in body
                   for function, body in sources[name]["functions"].items())
    if rule["kind"] == "lines":
        low, _, high = rule["value"].partition("-")
        return int(low) <= line <= int(high or low)
    text = sources[name]["lines"][line - 1] if 0 < line <= len(sources[name]["lines"]) else ""
    return re.search(rule["value"], text) is not None


def plan_covers(path):
    """Cover-point names from the first column of the plan's cover table."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    names = []
    in_section = False
    rules = None
    for text in lines:
        if re.match(r"^\d+\.\s+Cover points", text):
            in_section = True
            continue
        if in_section and re.match(r"^\d+\.\s+", text):
            break
        if not in_section:
            continue
        if text.startswith("Cover point "):
            rules = 1
            continue
        if rules is not None and re.match(r"^=+(\s+=+)+\s*$", text):
            rules += 1
            continue
        if rules == 2 and text.strip():
            first = text.split()[0]
            match = COVER_NAME.match(first)
            if match and not text.startswith(" "):
                names.append(match.group(1))
    if not names:
        sys.exit(f"{path}: no cover points found in the cover-point table")
    return names


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", nargs="+", help="coverage files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--json")
    parser.add_argument("--missed", help="file that receives the missed points")
    args = parser.parse_args()

    root = os.getcwd()
    points = read_points(args.data, root)
    rules = read_exclusions(args.exclusions)

    sources = {}
    totals = {"line": [0, 0], "branch": [0, 0]}
    excluded = {"line": 0, "branch": 0}
    covers = {}
    missed = []
    for (name, line, column, kind, comment), entry in sorted(points.items()):
        if kind == "user":
            label = comment.split(".")[-1]
            if label.startswith("cp_"):
                covers[label[3:]] = covers.get(label[3:], 0) + entry["count"]
            continue
        if not name.startswith("rtl" + os.sep) or kind not in totals:
            continue
        if name not in sources:
            with open(name) as handle:
                lines = handle.read().splitlines()
            sources[name] = {"lines": lines, "checks": check_sections(lines),
                             "functions": function_bodies(lines)}
        rule = next((r for r in rules if excluded_by(r, name, line, sources)), None)
        if rule:
            rule["points"] += 1
            excluded[kind] += 1
            continue
        totals[kind][1] += 1
        if entry["count"] > 0:
            totals[kind][0] += 1
        else:
            missed.append(f"{name}:{line}:{column} {kind} {comment}")

    failed = False
    print("RTL coverage (points hit / points, excluded points)")
    figures = {}
    for kind, (hit, total) in totals.items():
        if total == 0:
            print(f"  {kind:8s} no points found")
            failed = True
            continue
        percent = 100.0 * hit / total
        figures[kind] = round(percent, 2)
        state = "ok" if percent >= args.target else "BELOW TARGET"
        print(f"  {kind:8s} {hit:5d} / {total:5d}  {percent:6.2f}%  excluded {excluded[kind]:4d}  {state}")
        failed |= percent < args.target

    print("Exclusions")
    for rule in rules:
        print(f"  {rule['files']:22s} {rule['kind']}:{rule['value']:24s} {rule['points']:5d} points")
        if rule["points"] == 0:
            print(f"  {rule['where']}: exclusion matches no point")
            failed = True

    print("Cover points of the verification plan")
    planned = plan_covers(args.plan)
    cover_state = {}
    for name in planned:
        count = covers.get(name)
        state = "missing" if count is None else ("hit" if count > 0 else "missed")
        cover_state[name] = {"state": state, "count": count or 0}
        print(f"  {name:28s} {state:8s} {count or 0}")
        failed |= state != "hit"
    unplanned = sorted(set(covers) - set(planned))
    for name in unplanned:
        print(f"  {name:28s} not in the plan")
        failed = True

    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed) + "\n")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({"figures": figures, "totals": totals, "excluded": excluded,
                       "covers": cover_state}, handle, indent=1)
    print("coverage:", "FAIL" if failed else "PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
