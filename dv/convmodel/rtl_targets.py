#!/usr/bin/env python3
# ============================================================================
# rtl_targets.py : customer targets measured on the RTL
# ============================================================================

import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import time
import zlib

import numpy as np

import convmodel as cm
import gate

# ============================================================================
# Targets and cases
# ============================================================================

OPTIMUM_MARGIN_DB = 1.5
REDUCTION_DB      = 20.0
SETTLE_DB         = 1.0
SETTLE_WORDS      = 1 << 21

FILE_WORDS        = 1 << 21
WINDOW_WORDS      = gate.TAIL_WORDS
RUN_LIMIT_S       = 300

# case label, gate case name, description
CASES = (("a", "band-8", "noise 0.02-0.08"),
         ("b", "low-8", "noise 0-0.05"),
         ("c", "tone-8", "tone 3297/65536"),
         ("d", "level-30", "noise at -30 dBFS"),
         ("e", "level-c1.95", "noise at -12.2 dBFS"),
         ("f", "tone-10", "tone at -10 dBFS"),
         ("g", "band-16", "b16w14c20 noise"),
         ("h", "tone-16", "b16w14c20 tone"),
         ("i", "band-b2w8c14", "b2w8c14 noise"),
         ("j", "tone-b2w8c14", "b2w8c14 tone"),
         ("k", "bandwidth-8", "bandwidth 3%, 0-0.45"),
         ("l", "flat373-8", "noise 0-0.373"),
         ("m", "tone-8", "tone, magnitude"),
         ("n", "band-8", "noise 0.02-0.08, magnitude"),
         ("o", "tone-2", "b2w14c20 tone, magnitude"),
         ("p", "band-2", "b2w14c20 noise, magnitude"),
         ("q", "tone-16", "b16w14c20 tone, magnitude"),
         ("r", "tonehigh-16", "b16w14c20 high tone, magnitude"))
REDUCTION_CASE = "a"

# Magnitude-mode cases pass +magnitude=1 and count only when the measure
# test confirms the mode in its log.
MAGNITUDE_CASES = ("m", "n", "o", "p", "q", "r")
MAGNITUDE_LINE = "measure: magnitude mode"

# The measure test counts the good blocks decided in the last quarter of the
# run. GOOD_BOUND lies above the metric of every steady tracking block, so
# each qualified block there must be good and write the last-good bank.
QUARTER_LINE = re.compile(r"measure: last quarter: (\d+) blocks decided, (\d+) qualified, "
                          r"(\d+) good")

# Bandwidth alone, drawn within +-3% of the front-end corner, on wideband
# noise. B moves slowly, so the run is four times the settling target and
# the steady level is taken from its last quarter.
LOCAL_SPECS = {"bandwidth-8": {"name": "bandwidth-8", "build": "default",
                               "signal": "noise:0:0.45@-16", "only": "bandwidth"}}
CASE_WORDS = {"k": 1 << 23}
STEADY_FROM = {"k": 3 << 21}

# The sixteen-lane tones run exactly as long as in the gate, so both measure
# the same case. No window lies past the settling target there, so the
# steady level is taken from the last quarter, as the gate takes it.
GATE_WORDS = {"q": 1 << 21, "r": 1 << 21}
STEADY_FROM.update({"q": 3 << 19, "r": 3 << 19})

# Setting TARGET_CASES (labels, comma-separated) runs only those cases.
CASES_VARIABLE = "TARGET_CASES"


def gate_spec(name):
    if name in LOCAL_SPECS:
        return LOCAL_SPECS[name]
    for spec in gate.gate_cases():
        if spec["name"] == name:
            return spec
    raise KeyError(f"gate.py has no case {name}")


# ============================================================================
# RTL run
# ============================================================================

def simulate(args, spec, lane_file, out_file, log_file, words, magnitude):
    seed_name = spec.get("mismatch_seed", "kestrel")
    command = args.sim_command.format(seed=zlib.crc32(seed_name.encode()) & 0x7FFFFFFF,
                                      seed_name=seed_name, cfg=cfg_name(spec["build"]),
                                      stim_file=lane_file, out_file=out_file, words=words)
    if magnitude:
        command += " +magnitude=1"
    started = time.time()
    try:
        run = subprocess.run(command, shell=True, cwd=gate.ROOT, capture_output=True, text=True,
                             timeout=args.timeout)
        output, code = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired:
        output, code = f"stopped after {args.timeout} s\n", -1
    seconds = time.time() - started
    with open(log_file, "w") as handle:
        handle.write(command + "\n" + output)
    verdicts = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
    passed = code == 0 and bool(verdicts) and verdicts[-1].startswith("PASS: test measure")
    verdict = verdicts[-1] if verdicts else "no verdict line"
    if passed and magnitude and MAGNITUDE_LINE not in output:
        passed, verdict = False, "magnitude mode not confirmed by the measure test"
    quarter = QUARTER_LINE.search(output)
    blocks = dict(zip(("decided", "qualified", "good"), map(int, quarter.groups()))) \
        if quarter else None
    return {"passed": passed, "verdict": verdict, "seconds": round(seconds, 1),
            "command": command, "last_quarter": blocks}


def cfg_name(build):
    return "CFG_DEFAULT" if build == "default" else "CFG_" + build.upper()


# ============================================================================
# Measures
# ============================================================================

def spur_of(block, case):
    if case.signal.is_tone():
        return cm.measure_spur(block, case.signal, len(block) * case.build.lanes, "rect")["spur_db"]
    return cm.measure_spur(block, case.signal, 1 << 16, "blackmanharris")["spur_db"]


def settle_point(spurs, level):
    """End word of the first window after which every window stays within
    SETTLE_DB above level, None if the last one is outside."""
    outside = np.nonzero(np.asarray(spurs) > level + SETTLE_DB)[0]
    if not len(outside):
        return WINDOW_WORDS
    if outside[-1] + 1 >= len(spurs):
        return None
    return int((outside[-1] + 2) * WINDOW_WORDS)


def run_case(label, name, title, args):
    spec = gate_spec(name)
    lanes = gate.BUILDS[spec["build"]][0]
    case = gate.make_case(spec, FILE_WORDS)
    if spec.get("only") == "bandwidth":
        for values in (case.mismatch.gain, case.mismatch.offset, case.mismatch.skew):
            values[:] = 0.0
    words = GATE_WORDS.get(label, max(args.words, CASE_WORDS.get(label, 0)))
    magnitude = label in MAGNITUDE_CASES
    stem = f"{name}-magnitude" if magnitude else name
    lane_file = os.path.abspath(os.path.join(args.build_dir, f"{stem}.txt"))
    out_file = os.path.abspath(os.path.join(args.build_dir, f"{stem}.out"))
    log_file = os.path.join(args.build_dir, f"{stem}.log")
    result = {"case": label, "name": name, "title": title, "signal": spec["signal"],
              "build": spec["build"], "words": words, "lane_file_words": FILE_WORDS,
              "magnitude": magnitude}

    # lane file and least-squares fit, shared with the gate
    samples, _, equations = gate.prepare(case, spec, lane_file)

    # RTL against the C model, every output word recorded
    if os.path.exists(out_file):
        os.remove(out_file)
    result["sim"] = simulate(args, spec, lane_file, out_file, log_file, words, magnitude)
    result["sim"]["words_per_s"] = round(words / max(result["sim"]["seconds"], 1e-3))
    if not result["sim"]["passed"]:
        result["problem"] = f"simulation failed ({result['sim']['verdict']}), see {log_file}"
        return result
    out = np.fromfile(out_file, dtype=np.int64, sep=" ")
    if out.size != words * lanes:
        result["problem"] = f"{out.size // lanes} output words recorded, {words} expected"
        return result
    out = out.reshape(-1, lanes)
    window_of = lambda start, count: np.take(samples, np.arange(start, start + count), axis=0,
                                             mode="wrap")

    # Alignment: the reset bank passes samples through unchanged, so the words
    # before the first update must equal the file.
    head = window_of(0, 1 << 14)
    same = np.all(out[:len(head)] == head, axis=1)
    result["aligned_words"] = int(np.argmin(same)) if not same.all() else len(head)
    if result["aligned_words"] < 1024:
        result["problem"] = f"output does not line up with the lane file " \
                            f"({result['aligned_words']} leading words equal)"
        return result

    # spur before, after and with the least-squares bank, on the last window
    first = words - WINDOW_WORDS
    full = cm.solve_bank(equations, case.build,
                         np.zeros(lanes) if case.signal.is_tone() else None)
    optimum_out, _ = cm.correct_fixed(window_of(first - 1, WINDOW_WORDS + 2),
                                      cm.round_bank(full, case.build), case.build)
    result["before"] = spur_of(window_of(first, WINDOW_WORDS), case)
    result["after"] = spur_of(out[first:], case)
    result["optimum"] = spur_of(optimum_out[1:-1], case)

    # Settling on consecutive windows, steady level from those past the
    # target. A tone's spur keeps falling below the optimum, so it settles
    # against the higher of the optimum and its steady level.
    spurs = [spur_of(out[start:start + WINDOW_WORDS], case)
             for start in range(0, words - WINDOW_WORDS + 1, WINDOW_WORDS)]
    tail = spurs[STEADY_FROM.get(label, SETTLE_WORDS) // WINDOW_WORDS:]
    result["windows"] = [round(s, 2) for s in spurs]
    result["steady"] = float(np.median(tail))
    level = result["steady"]
    if case.signal.is_tone():
        level = max(level, result["optimum"])
    result["settle_level"] = level
    result["settle"] = settle_point(spurs, level)
    return result


# ============================================================================
# Figures
# ============================================================================

def figures(result, target):
    rows = []
    label = result["case"]

    def add(what, value, text, passed, bound):
        rows.append({"case": label, "build": result["build"], "figure": what, "value": value,
                     "text": text,
                     "target": bound, "status": "PASS" if passed else "MISS",
                     "measured_by": f"make {target}"})

    def missing(what, bound):
        rows.append({"case": label, "build": result["build"], "figure": what, "value": None,
                     "text": "not measured", "target": bound, "status": "FAIL",
                     "measured_by": f"make {target}"})

    margin_bound = f"<= {OPTIMUM_MARGIN_DB} dB"
    reduction_bound = f">= {REDUCTION_DB:.0f} dB"
    settle_bound = f"<= {SETTLE_WORDS / 2 ** 20:.0f}M"
    good_bound = "all good"

    def last_good():
        quarter = result.get("sim", {}).get("last_quarter")
        if quarter is None:
            missing("last-good written", good_bound)
        else:
            good, qualified = quarter["good"], quarter["qualified"]
            add("last-good written", good, f"{good} of {qualified}", 0 < good == qualified,
                good_bound)

    if "problem" in result:
        missing("after - optimum", margin_bound)
        if "0.02:0.08" in result["signal"]:
            missing("before - after", reduction_bound)
        missing("settling", settle_bound)
        last_good()
        return rows

    excess = result["after"] - result["optimum"]
    add("after - optimum", excess, f"{excess:+.2f} dB", excess <= OPTIMUM_MARGIN_DB, margin_bound)
    if "0.02:0.08" in result["signal"]:
        reduction = result["before"] - result["after"]
        add("before - after", reduction, f"{reduction:.2f} dB", reduction >= REDUCTION_DB,
            reduction_bound)
    settle = result["settle"]
    if settle is None:
        add("settling", None, f"> {result['words'] / 2 ** 20:.2f}M", False, settle_bound)
    else:
        add("settling", settle, f"{settle / 2 ** 20:.3f}M", settle <= SETTLE_WORDS, settle_bound)
    last_good()
    return rows


def print_report(results, rows):
    print()
    print(f"{'case':<22} {'spur before':>11} {'after':>8} {'optimum':>8} {'steady':>8} "
          f"{'good':>7} {'sim s':>6} {'words/s':>8}")
    for r in results:
        name = f"({r['case']}) {r['title']}"
        if "problem" in r:
            print(f"{name:<22} {r['problem']}")
            continue
        quarter = r["sim"]["last_quarter"]
        good = f"{quarter['good']}/{quarter['qualified']}" if quarter else "-"
        print(f"{name:<22} {r['before']:11.2f} {r['after']:8.2f} {r['optimum']:8.2f} "
              f"{r['steady']:8.2f} {good:>7} {r['sim']['seconds']:6.0f} "
              f"{r['sim']['words_per_s']:8d}")
    print()
    print(f"{'case':<5} {'build':<10} {'figure':<16} {'value':>12} {'target':>10} "
          f"{'status':>7}  measured by")
    for row in rows:
        print(f"{row['case']:<5} {row['build']:<10} {row['figure']:<16} {row['text']:>12} "
              f"{row['target']:>10} {row['status']:>7}  {row['measured_by']}")


def main():
    parser = argparse.ArgumentParser(description="customer targets measured on the RTL")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--sim-command", required=True,
                        help="simulator command with {seed} {seed_name} {cfg} {stim_file} "
                             "{out_file} {words}")
    parser.add_argument("--words", type=int, default=FILE_WORDS + (1 << 20),
                        help="words per run, past the settling target to give the steady level")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per simulation")
    parser.add_argument("--only", default=os.environ.get(CASES_VARIABLE, ""),
                        help=f"comma-separated case labels (default ${CASES_VARIABLE})")
    parser.add_argument("--make-target", default="targets")
    parser.add_argument("--json")
    args = parser.parse_args()

    if args.words < SETTLE_WORDS + 4 * WINDOW_WORDS or args.words % WINDOW_WORDS:
        parser.error(f"--words must be a multiple of {WINDOW_WORDS} and at least "
                     f"{SETTLE_WORDS + 4 * WINDOW_WORDS}")
    os.makedirs(args.build_dir, exist_ok=True)
    labels = [label.strip() for label in args.only.split(",") if label.strip()]
    unknown = sorted(set(labels) - {c[0] for c in CASES})
    if unknown:
        parser.error(f"no case {', '.join(unknown)}")
    chosen = [c for c in CASES if not labels or c[0] in labels]

    with concurrent.futures.ThreadPoolExecutor(max_workers=min(args.jobs, 4)) as pool:
        results = list(pool.map(lambda c: run_case(*c, args), chosen))
    rows = [row for result in results for row in figures(result, args.make_target)]
    print_report(results, rows)

    slow = [r["name"] for r in results if r.get("sim", {}).get("seconds", 0) > RUN_LIMIT_S]
    if slow:
        print(f"simulation longer than {RUN_LIMIT_S} s: {', '.join(slow)}")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({"words": args.words, "lane_file_words": FILE_WORDS,
                       "window_words": WINDOW_WORDS, "cases": results, "figures": rows},
                      handle, indent=1, default=float)
    measured = sum(row["status"] != "FAIL" for row in rows)
    missed = sum(row["status"] == "MISS" for row in rows)
    print(f"{measured} figures measured ({missed} MISS), {len(rows) - measured} not measured")
    return 0 if rows and measured == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
