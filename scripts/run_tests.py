#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run a test list and record each verdict
# ============================================================================
"""Run the tests of one list file in parallel and record their verdicts.

List lines are ``build test seed_name [plusarg ...]``; ``#`` starts a comment.
A test passes only when the command exits 0 and its output holds a line that
starts with ``PASS``. A test named in the known-failure list (--known, the
calibration engine's list by default) is run and reported, but its failure
does not fail the run.
"""

import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import zlib

KNOWN_FAILURES = "dv/tests/known_failures.list"
COVER_POINTS = "dv/tb/chg_cover.sv"
TIMEOUT_S = 900


def seed_of(name):
    return zlib.crc32(name.encode()) & 0x7FFFFFFF


def cfg_of(build):
    return "CFG_DEFAULT" if build == "default" else "CFG_" + build.upper()


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3:
                sys.exit(f"{path}: malformed line: {line.strip()}")
            tests.append({"build": words[0], "test": words[1], "seed_name": words[2],
                          "plusargs": words[3:]})
    return tests


def read_known(path):
    known = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) >= 3:
                    known.add(tuple(words[:3]))
    return known


def test_name(test):
    name = os.path.basename(test["test"]).replace(".f:", ".").replace(":", ".")
    return f"{test['build']}.{name}.{test['seed_name']}"


def unit_fields(test):
    # unit tests name their file list and top as the test, e.g. dv/unit/error.f:chg_error_tb
    filelist, _, top = test["test"].partition(":")
    return filelist, top or "tb"


def run_one(test, args, verilator_bins):
    name = test_name(test)
    work = os.path.abspath(os.path.join(args.out, name))
    os.makedirs(work, exist_ok=True)
    seed = seed_of(test["seed_name"])
    plusargs = " ".join(test["plusargs"])
    if args.verilator:
        binary = verilator_bins[bench_of(test)]
        command = (f"{binary} +verilator+seed+{seed} +verilator+rand+reset+2 +test={test['test']} "
                   f"+seed_name={test['seed_name']} {plusargs}")
        if args.coverage:
            coverage_file = os.path.join(work, "coverage.dat")
            if os.path.exists(coverage_file):
                os.remove(coverage_file)
            command += f" +verilator+coverage+file+{coverage_file}"
    else:
        filelist, top = unit_fields(test)
        command = args.command.format(filelist=filelist, top=top, cfg=cfg_of(test["build"]), seed=seed,
                                      seed_name=test["seed_name"], test=test["test"], plusargs=plusargs)
    try:
        result = subprocess.run(command, shell=True, capture_output=True, text=True,
                                timeout=TIMEOUT_S)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nwall-clock time-out after {TIMEOUT_S} s\n"
        code = -1
    with open(os.path.join(work, "output.txt"), "w") as handle:
        handle.write(command + "\n" + output)
    passed, verdict = outcome(output, code)
    return {"name": name, "passed": passed, "code": code, "verdict": verdict}


def outcome(output, code):
    """Pass flag and verdict line of one run's output and exit code."""
    verdict_lines = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
    # an assertion or check reported by the simulator fails the test whatever its verdict line says
    reported = [line for line in output.splitlines() if line.startswith(("ERROR", "%Error"))]
    passed = code == 0 and not reported and any(line.startswith("PASS") for line in verdict_lines) \
        and not any(line.startswith("FAIL") for line in verdict_lines)
    verdict = verdict_lines[-1] if verdict_lines else "no verdict line"
    if reported and code == 0:
        verdict = reported[0]
    return passed, verdict


def bench_of(test):
    filelist, top = unit_fields(test) if ".f:" in test["test"] else ("dv/tb/tb.f", "tb")
    return test["build"], filelist, top


def build_one_verilator(bench, args):
    build, filelist, top = bench
    root = os.getcwd()
    folder = os.path.abspath(os.path.join(args.out, "verilator", build if top == "tb" else f"{build}.{top}"))
    os.makedirs(folder, exist_ok=True)
    # The tests are inlined into one coroutine of some 10^5 lines, which the
    # C++ compiler takes up to two hours to optimize, so it is built at -O0.
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
               "-MAKEFLAGS", "OPT_FAST=-O0",
               "-Mdir", folder, "-o", "tb_sim", f"+define+CHG_BUILD={cfg_of(build)}",
               "-Irtl", "-Idv/tb", "-f", filelist, os.path.join(root, "dv/model/chg_model.c"),
               "-CFLAGS", f"-I{root}/include -I{root}/dv/model", "--top-module", top]
    if args.coverage:
        command[1:1] = ["--coverage-line", "--coverage-user"]
        command[command.index("--top-module"):command.index("--top-module")] = [COVER_POINTS]
    result = subprocess.run(command, capture_output=True, text=True)
    with open(os.path.join(folder, "build.txt"), "w") as handle:
        handle.write(" ".join(command) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        sys.exit(f"Verilator build of {build} {top} failed, see {folder}/build.txt")
    return bench, os.path.join(folder, "tb_sim")


def build_verilator(benches, args):
    return dict(build_one_verilator(bench, args) for bench in sorted(benches))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--command", default="")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--known", default=KNOWN_FAILURES)
    args = parser.parse_args()

    tests = read_list(args.list)
    if not tests:
        sys.exit(f"{args.list}: no tests")
    known = read_known(args.known)
    verilator_bins = build_verilator({bench_of(t) for t in tests}, args) if args.verilator else {}

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda test: run_one(test, args, verilator_bins), tests))

    failed = 0
    for test, result in zip(tests, results):
        key = (test["build"], test["test"], test["seed_name"])
        result["known_failure"] = key in known
        state = "pass" if result["passed"] else ("known failure" if key in known else "FAIL")
        if not result["passed"] and key not in known:
            failed += 1
        print(f"{state:14s} {result['name']:60s} {result['verdict']}")
    tag = os.path.splitext(os.path.basename(args.list))[0] + ("_verilator" if args.verilator else "")
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, f"{tag}.json"), "w") as handle:
        json.dump(results, handle, indent=1)
    if args.coverage:
        # the coverage summary merges exactly the files of this run
        with open(os.path.join(args.out, f"{tag}_coverage.txt"), "w") as handle:
            for test in tests:
                path = os.path.join(os.path.abspath(args.out), test_name(test), "coverage.dat")
                if os.path.exists(path):
                    handle.write(path + "\n")
                else:
                    print(f"no coverage data from {test_name(test)}")
                    failed += 1
    print(f"{args.list}: {len(tests) - failed} of {len(tests)} passed or known")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
