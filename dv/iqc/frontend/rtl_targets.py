#!/usr/bin/env python3
# ============================================================================
# rtl_targets.py : image targets of the I/Q corrector measured on the RTL
# ============================================================================

import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time
import types
import zlib

import numpy as np

import frontend as fe
import gate

# ============================================================================
# Run lengths
# ============================================================================

# Cases run for the gate's lengths by default. Where the simulator is slower
# than about 10^6 beats a minute, --samples and --switch-samples shorten them
# (2^20 is the settling target and the least that tests it).
RTL_SAMPLES = gate.SAMPLES
RTL_SWITCH_SAMPLES = gate.SWITCH_SAMPLES
MEASURE_SAMPLES = gate.MEASURE_SAMPLES
WINDOW_SAMPLES = 1 << 16

ADDR_COUNTERS = 0x080
ADDR_BANK_ACTIVE = 0x800
COUNTERS = 12


def rtl_specs(prefixes):
    cases = gate.gate_cases()
    return [s for s in cases if not prefixes or any(s["name"].startswith(p) for p in prefixes)]


def signed_word(value):
    return value - (1 << 32) if value & 0x80000000 else value


# ============================================================================
# Files
# ============================================================================

def write_stimulus(path, record, build):
    s_count = build.samples
    beats = record.length // s_count
    table = np.zeros((beats, 2 + 2 * s_count), np.int64)
    table[:, 0] = 1
    table[:, 1] = (record.over.reshape(beats, s_count).astype(np.int64)
                   << np.arange(s_count)).sum(axis=1)
    table[:, 2::2] = record.y_i.reshape(beats, s_count)
    table[:, 3::2] = record.y_q.reshape(beats, s_count)
    with open(path, "w") as handle:
        handle.write(f"# {beats} beats of {s_count} samples\n")
        for row in table:
            handle.write(f"1 {row[1]:x} " + " ".join(map(str, row[2:])) + "\n")
    return beats


def write_registers(path, settings, magnitude):
    words = gate.setting_words(settings)
    ctrl = gate.CTRL_ENABLE | (gate.CTRL_MAGNITUDE if magnitude else 0)
    with open(path, "w") as handle:
        for addr, data in sorted(words.items()):
            handle.write(f"{addr:03x} {data:08x}\n")
        handle.write(f"{gate.ADDR_CTRL:03x} {ctrl:08x}\n")
    return [(addr, data) for addr, data in sorted(words.items())] + [(gate.ADDR_CTRL, ctrl)]


def read_output(path, build):
    """Output beats, the final active bank and the counters."""
    samples, bank, counters = [], {}, None
    with open(path) as handle:
        for line in handle:
            items = line.split()
            if not items:
                continue
            if items[0] == "#":
                if items[1] == "BANK":
                    bank[int(items[2])] = int(items[3])
                elif items[1] == "COUNTERS":
                    counters = [int(v) for v in items[2:]]
                continue
            samples.append([int(v) for v in items])
    table = np.array(samples, np.int64).reshape(-1, 2 * build.samples)
    fields = [bank.get(index) for index in range(build.fields)]
    return table[:, 0::2].reshape(-1), table[:, 1::2].reshape(-1), fields, counters


# ============================================================================
# Runs
# ============================================================================

def simulate(args, spec, build_name, paths):
    seed_name = f"{spec['name']}-{args.signal_seed}"
    command = args.sim_command.format(seed=zlib.crc32(seed_name.encode()) & 0x7FFFFFFF,
                                      seed_name=seed_name, cfg=cfg_name(build_name),
                                      stim_file=paths["stim"], out_file=paths["out"],
                                      regs_file=paths["regs"])
    started = time.time()
    try:
        run = subprocess.run(command, shell=True, cwd=gate.ROOT, capture_output=True, text=True,
                             timeout=args.timeout)
        output, code = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired:
        output, code = f"stopped after {args.timeout} s\n", -1
    with open(paths["log"], "w") as handle:
        handle.write(command + "\n" + output)
    verdicts = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
    verdict = verdicts[-1] if verdicts else "no verdict line"
    passed = code == 0 and verdict.startswith("PASS: test measure")
    return {"passed": passed, "verdict": verdict, "seconds": round(time.time() - started, 1)}


def cfg_name(build_name):
    return "CFG_DEFAULT" if build_name == "default" else "CFG_" + build_name.upper()


def window_levels(z, x, signal, start, total):
    levels = []
    for begin in range(start, total - WINDOW_SAMPLES + 1, WINDOW_SAMPLES):
        part = slice(begin, begin + WINDOW_SAMPLES)
        levels.append(-fe.measure_irr(z[part], x[part], signal)["irr_db"])
    return np.array(levels)


def run_case(spec, args, library):
    started = time.time()
    build = fe.BUILDS[args.build]
    settings = gate.apply_overrides(gate.reset_settings(build), args.set)
    magnitude = args.mode == "magnitude"
    lengths = types.SimpleNamespace(samples=args.samples, switch_samples=args.switch_samples,
                                    signal_seed=args.signal_seed)
    front_end = gate.front_end_of(spec, build, args)
    record, signal, switch_at = gate.make_input(spec, build, front_end, lengths)
    total = record.length
    stem = os.path.join(os.path.abspath(args.build_dir), spec["name"])
    paths = {"stim": stem + ".stim", "out": stem + ".out", "regs": stem + ".regs",
             "log": stem + ".log"}
    beats = write_stimulus(paths["stim"], record, build)
    writes = write_registers(paths["regs"], settings, magnitude)

    # model on the same stimulus and writes
    model = gate.Model(library, build)
    try:
        for addr, data in writes:
            model.write(addr, data)
        ref_i, ref_q, _, events = model.run(record.y_i, record.y_q, record.over)
        model_bank = [signed_word(model.read(ADDR_BANK_ACTIVE + 4 * f)) for f in range(build.fields)]
        model_counters = [model.read(ADDR_COUNTERS + 4 * c) for c in range(COUNTERS)]
    finally:
        model.close()

    # RTL
    sim = simulate(args, spec, args.build, paths)
    result = {"name": spec["name"], "kind": spec["kind"], "signal": spec["signal"],
              "first": spec.get("first"), "mode": args.mode, "samples": total, "beats": beats,
              "sim": sim}
    failed = []
    if not sim["passed"]:
        failed.append(f"simulation: {sim['verdict']}")
    try:
        z_i, z_q, bank, counters = read_output(paths["out"], build)
    except (OSError, ValueError) as error:
        failed.append(f"output file: {error}")
        result["failed"] = failed
        result["seconds"] = round(time.time() - started, 1)
        return result

    # against the model
    same = min(len(z_i), len(ref_i))
    mismatched = int(np.sum((z_i[:same] != ref_i[:same]) | (z_q[:same] != ref_q[:same])))
    result["compare"] = {"rtl_samples": int(len(z_i)), "model_samples": int(len(ref_i)),
                         "mismatched": mismatched, "bank_equal": bank == model_bank,
                         "counters_equal": counters == model_counters}
    if len(z_i) != total:
        failed.append(f"{len(z_i)} output samples for {total} input samples")
    if mismatched:
        failed.append(f"{mismatched} output samples differ from the model")
    if bank != model_bank:
        failed.append("final active bank differs from the model")
    if counters != model_counters:
        failed.append("counters differ from the model")
    if len(z_i) < total:
        result["failed"] = failed
        result["seconds"] = round(time.time() - started, 1)
        return result

    # figures
    z = z_i[:total].astype(float) + 1j * z_q[:total].astype(float)
    stretch = slice(max(0, total - args.measure), total)
    blind, _ = fe.blind_fixed_point(front_end, signal, build)
    ls_bank, _ = fe.least_squares(record, build, start=max(switch_at, total - args.measure))
    final = fe.Bank.from_fields([0 if v is None else v for v in bank], build)
    levels = window_levels(z, record.x, fe.Signal.parse(spec.get("first", spec["signal"])), 0,
                           switch_at or total)
    steady = float(10 * np.log10(np.mean(10 ** (levels[-max(1, len(levels) // 4):] / 10))))
    above = np.nonzero(levels > steady + gate.SETTLE_DB)[0]
    settle = 0 if not len(above) else (None if above[-1] + 1 >= len(levels)
                                       else int((above[-1] + 1) * WINDOW_SAMPLES))
    result.update({
        "irr": fe.measure_irr(z[stretch], record.x[stretch], signal),
        "irr_bank": fe.bank_irr(front_end, final, signal),
        "irr_ls": fe.bank_irr(front_end, fe.Bank.from_fields(ls_bank.fields(build), build), signal),
        "irr_blind": fe.bank_irr(front_end, blind, signal),
        "irr_reset": fe.bank_irr(front_end, fe.Bank.zero(build), signal),
        "mean": fe.residual_mean(z[stretch] - record.reference[stretch]),
        "window_levels": [round(float(v), 2) for v in levels], "settle": settle,
        "counters": counters,
    })
    if switch_at:
        after = window_levels(z, record.x, signal, switch_at, total)
        result["held_windows_irr"] = [round(float(-v), 2) for v in after]

    # targets on what the shortened run shows
    if spec["kind"] != "report":
        for branch in ("i", "q"):
            if abs(result["mean"][branch]) >= gate.MEAN_LIMIT_LSB:
                failed.append(f"residual mean {branch.upper()} {result['mean'][branch]:+.2f} LSB")
        if settle is None or settle > gate.SETTLE_SAMPLES:
            failed.append("not within 1 dB of its last image level in 2^20 samples")
    if spec["kind"] == "asym" and result["irr"]["irr_db"] < gate.IRR_TARGET_DB:
        failed.append(f"IRR {result['irr']['irr_db']:.1f} dB")
    if spec["kind"] == "sym":
        excess = result["irr_blind"]["irr_db"] - result["irr"]["irr_db"]
        if abs(excess) > gate.BLIND_MARGIN_DB:
            failed.append(f"image {excess:+.1f} dB from the blind fixed point")
    if spec["kind"] == "switch" and min(result["held_windows_irr"]) < gate.IRR_TARGET_DB:
        failed.append(f"IRR fell to {min(result['held_windows_irr']):.1f} dB after the switch")
    result["failed"] = failed
    result["seconds"] = round(time.time() - started, 1)
    # The beat files of a case that agrees with the model can be made again
    # from the seeds, and are large.
    agrees = sim["passed"] and not mismatched and bank == model_bank and counters == model_counters
    if agrees and not args.keep:
        for key in ("stim", "out"):
            os.remove(paths[key])
    return result


# ============================================================================
# Report
# ============================================================================

def print_table(results):
    print(f"{'case':<16} {'kind':<7} {'beats':>8} {'sim s':>7} {'model':>6} {'IRR':>6} "
          f"{'worst':>6} {'bank':>6} {'LS':>6} {'blind':>6} {'mean I':>7} {'mean Q':>7} "
          f"{'settle':>7}  verdict")
    for r in results:
        compare = r.get("compare", {})
        agree = "ok" if compare and not compare["mismatched"] and compare["bank_equal"] \
            and compare["counters_equal"] and compare["rtl_samples"] == r["samples"] else "DIFF"
        if "irr" not in r:
            print(f"{r['name']:<16} {r['kind']:<7} {r['beats']:8d} {r['sim']['seconds']:7.1f} "
                  f"{agree:>6}  FAIL: " + "; ".join(r["failed"]))
            continue
        verdict = "report" if r["kind"] == "report" and not r["failed"] else \
            ("pass" if not r["failed"] else "FAIL: " + "; ".join(r["failed"]))
        print(f"{r['name']:<16} {r['kind']:<7} {r['beats']:8d} {r['sim']['seconds']:7.1f} "
              f"{agree:>6} {r['irr']['irr_db']:6.1f} {r['irr']['worst_db']:6.1f} "
              f"{r['irr_bank']['irr_db']:6.1f} {r['irr_ls']['irr_db']:6.1f} "
              f"{r['irr_blind']['irr_db']:6.1f} {r['mean']['i']:+7.3f} {r['mean']['q']:+7.3f} "
              f"{gate.samples_text(r['settle']):>7}  {verdict}")


def main():
    parser = argparse.ArgumentParser(description="image targets on the RTL")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--sim-command", required=True,
                        help="command template with {seed}, {seed_name}, {cfg}, {stim_file}, "
                             "{out_file} and {regs_file}")
    parser.add_argument("--json", help="write every result here")
    parser.add_argument("--model", default=gate.MODEL_SOURCE)
    parser.add_argument("--build", default="default", choices=sorted(fe.BUILDS))
    parser.add_argument("--mode", default="magnitude", choices=("magnitude", "sign"))
    parser.add_argument("--set", action="append", default=[], help="setting override, as in gate.py")
    parser.add_argument("--only", default="", help="comma-separated case name prefixes")
    parser.add_argument("--samples", type=int, default=RTL_SAMPLES)
    parser.add_argument("--switch-samples", type=int, default=RTL_SWITCH_SAMPLES)
    parser.add_argument("--measure", type=int, default=MEASURE_SAMPLES)
    parser.add_argument("--front-end", default="osprey")
    parser.add_argument("--signal-seed", default="heron")
    parser.add_argument("--order", type=int, default=fe.FILTER_ORDER)
    parser.add_argument("--corner", type=float, default=fe.FILTER_CORNER)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulation")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--keep", action="store_true", help="keep the beat files of passing cases")
    args = parser.parse_args()

    os.makedirs(args.build_dir, exist_ok=True)
    library = gate.build_library(args.build_dir, args.model)
    specs = rtl_specs([p for p in args.only.split(",") if p])
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_case, spec, args, library) for spec in specs]
        results = []
        for spec, run in zip(specs, runs):
            result = run.result()
            print(f"  ran {spec['name']} in {result['seconds']} s "
                  f"(simulation {result['sim']['seconds']} s)", flush=True)
            results.append(result)
    print_table(results)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1, default=float)
    failed = sum(1 for r in results if r["failed"])
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
