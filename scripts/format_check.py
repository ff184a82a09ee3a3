#!/usr/bin/env python3
# ============================================================================
# format_check.py : Verible format check and in-place format of the RTL
# ============================================================================
"""Check or apply the Verible format of every file of the RTL file lists.

A missing formatter or a file it cannot parse fails, also with --inplace.
"""

import argparse
import difflib
import os
import re
import shutil
import subprocess
import sys

FORMATTER = "verible-verilog-format"
FLAGS = "rtl/lint/verible_format.flags"
LISTS = ["rtl/chg_tiadc.f", "rtl/chg_iqc.f"]

INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def read_list(path):
    sources, folders = [], []
    with open(path) as handle:
        for line in handle:
            for word in line.split("//", 1)[0].split():
                if word.startswith("+incdir+"):
                    folders += word[len("+incdir+"):].split("+")
                elif word.endswith(".f"):
                    more_sources, more_folders = read_list(word)
                    sources += more_sources
                    folders += more_folders
                elif not word.startswith(("-", "+")):
                    sources.append(word)
    return sources, folders


def included(path, folders):
    with open(path) as handle:
        names = INCLUDE.findall(handle.read())
    found = []
    for name in names:
        places = [os.path.join(folder, name) for folder in folders]
        places = [place for place in places if os.path.isfile(place)]
        if not places:
            sys.exit(f"{path}: include {name} not found on the list's folders")
        found.append(os.path.normpath(places[0]))
    return found


def design_files(lists):
    files = []
    for filelist in lists:
        sources, folders = read_list(filelist)
        pending = [os.path.normpath(source) for source in sources]
        while pending:
            path = pending.pop(0)
            if path in files:
                continue
            if not os.path.isfile(path):
                sys.exit(f"{filelist}: {path} not found")
            files.append(path)
            pending += included(path, folders)
    return files


def formatted(path):
    command = [FORMATTER, f"--flagfile={FLAGS}", "--failsafe_success=false", path]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return None, result.stderr.strip() or f"exit status {result.returncode}"
    return result.stdout, ""


def changed_lines(old, new):
    diff = difflib.unified_diff(old.splitlines(), new.splitlines(), lineterm="", n=0)
    return sum(1 for line in diff if line.startswith("-") and not line.startswith("---"))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--inplace", action="store_true", help="write the formatted text back")
    parser.add_argument("lists", nargs="*", default=LISTS, help="RTL file lists")
    args = parser.parse_args()

    if shutil.which(FORMATTER) is None:
        sys.exit(f"format: {FORMATTER} not found")
    if not os.path.isfile(FLAGS):
        sys.exit(f"format: {FLAGS} not found")

    files = design_files(args.lists)
    if not files:
        sys.exit("format: the file lists name no source")

    errors, differing = [], []
    for path in files:
        with open(path) as handle:
            old = handle.read()
        new, error = formatted(path)
        if new is None:
            print(f"{path}: formatter error\n{error}")
            errors.append(path)
        elif new != old and args.inplace:
            with open(path, "w") as handle:
                handle.write(new)
            print(f"{path}: formatted, {changed_lines(old, new)} lines rewritten")
        elif new != old:
            print(f"{path}: {changed_lines(old, new)} lines not in format")
            differing.append(path)

    print(f"format: {len(files)} files, {len(differing)} to format, {len(errors)} formatter errors")
    if differing:
        print("format: make format rewrites them")
    sys.exit(1 if errors or differing else 0)


if __name__ == "__main__":
    main()
