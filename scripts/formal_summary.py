#!/usr/bin/env python3
# ============================================================================
# formal_summary.py : verdict of every SymbiYosys task
# ============================================================================
"""Collect the status of every task of the given .sby files.

A task passes only when its work folder holds a status file that reads PASS.
A missing folder, an unknown or undecided result, a time-out or an error
fails the run.
"""

import argparse
import os
import re
import sys


def sections_of(path):
    """Lines of each [section] of a .sby file, comments removed."""
    sections = {}
    section = None
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            match = re.match(r"^\[(\w+)\]$", text)
            if match:
                section = sections.setdefault(match.group(1), [])
            elif section is not None and text:
                section.append(text)
    return sections


def options_of(sections, task):
    options = {}
    for text in sections.get("options", []):
        if ":" in text.split()[0]:
            tag, _, text = text.partition(":")
            if tag.strip() != task:
                continue
        words = text.split()
        if len(words) >= 2:
            options[words[0]] = words[1]
    return options


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="folder that holds the task folders")
    parser.add_argument("sby", nargs="+")
    args = parser.parse_args()

    failed = 0
    count = 0
    for path in args.sby:
        name = os.path.splitext(os.path.basename(path))[0]
        sections = sections_of(path)
        for task in [text.split()[0] for text in sections.get("tasks", [])] or [""]:
            count += 1
            folder = os.path.join(args.out, f"{name}_{task}" if task else name)
            status_file = os.path.join(folder, "status")
            status = "no result"
            if os.path.exists(status_file):
                with open(status_file) as handle:
                    words = handle.read().split()
                status = words[0] if words else "empty status"
            options = options_of(sections, task)
            mode = options.get("mode", "?")
            depth = options.get("depth", "?")
            print(f"{name:16s} {task:8s} {mode:6s} depth {depth:>3s}  {status}")
            failed += status != "PASS"
    print(f"formal: {count - failed} of {count} tasks passed")
    sys.exit(1 if failed or not count else 0)


if __name__ == "__main__":
    main()
