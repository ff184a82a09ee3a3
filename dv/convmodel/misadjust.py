#!/usr/bin/env python3
# ============================================================================
# misadjust.py : predicted and measured misadjustment in both update modes
# ============================================================================

import argparse
import copy
import os
import subprocess
import sys

import numpy as np

import convmodel as cm
import gate

# steady-state variance factor of a sign update, sqrt(pi / 8)
SIGN_FACTOR = np.sqrt(np.pi / 8.0)
# mean of 2^L(e) / e for a mantissa spread evenly in log, 1 / (2 ln 2),
# for the power-of-two steps of K
POWER_FACTOR = 1.0 / (2.0 * np.log(2.0))
PERTURB = {"K": 4096, "G": 2048, "S": 2048, "B": 2048}

# tracking shifts of the magnitude mode (SHIFT_MIN, SHIFT_SPAN) for K, G, S, B
MAG_TRK = [(2, 0), (3, 0), (0, 0), (8, 0)]
GEAR_MAG = 0x1C
CTRL_ENABLE = 0x1
CTRL_MAGNITUDE = 0x2


# ============================================================================
# Engine runs
# ============================================================================

def bank_writes(bank, lanes):
    writes = []
    for lane in range(lanes):
        for index, field in enumerate(cm.FIELDS):
            value = int(bank[field][lane])
            writes.append((gate.BANK_SHADOW + 0x10 * lane + 4 * index, value & 0xFFFFFFFF))
    writes.append((gate.CTRL, 0x100))
    return writes


def mag_word(shifts):
    word = 0
    for field, (shift_min, span) in enumerate(shifts):
        word |= (shift_min | (span << 5)) << (8 * field)
    return word


def run(driver, spec, lane_file, clocks, writes, enable, magnitude=False):
    """The enable goes last among the writes, so it carries the mode."""
    lanes, width, coef_w = gate.BUILDS[spec["build"]]
    command = [driver, str(lanes), str(width), str(coef_w), lane_file, "-x", "-n", str(clocks)]
    if enable:
        writes = writes + [(gate.CTRL, CTRL_ENABLE | (CTRL_MAGNITUDE if magnitude else 0))]
    for addr, data in writes:
        command += ["-w", f"0x{addr:03x}=0x{data:08x}"]
    text = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    return gate.parse_blocks(text, lanes)


def tracking_only(gears):
    """Both gears set to the tracking gear with every step pinned at its
    floor, so a committed bank is held and the stationary spread is measured."""
    same = copy.deepcopy(gears)
    same["trk"]["steps"] = [(q_min, q_min, q_min) for q_min, _, _ in gears["trk"]["steps"]]
    same["acq"] = copy.deepcopy(same["trk"])
    return same


# ============================================================================
# Figures
# ============================================================================

def sensitivities(driver, spec, periodic_file, bank, gears):
    """Error per field LSB, from a deterministic periodic record."""
    lanes, width, coef_w = gate.BUILDS[spec["build"]]
    base_writes = gate.gear_writes(tracking_only(gears), lanes, coef_w, width)
    clocks = 3 * ((1 << gears["trk"]["block_log2"]) + 128) + 64
    base = run(driver, spec, periodic_file, clocks, base_writes + bank_writes(bank, lanes), False)[-1]
    alpha = {}
    for field, delta in PERTURB.items():
        moved = {f: bank[f].copy() for f in cm.FIELDS}
        moved[field][0] += delta
        row = run(driver, spec, periodic_file, clocks,
                  base_writes + bank_writes(moved, lanes), False)[-1]
        alpha[field] = (row["E" + field][0] - base["E" + field][0]) / delta
    return alpha


def predicted(mode, sigma, alpha, index, gears, step_shift):
    """Stationary variance in LSB^2 and time constant in blocks of one field.
    A magnitude update is proportional (LMS) while the error is well above
    the shift and falls back to the 1 LSB step below it. G, S and B are
    shifted by the block's own step shift as well."""
    if mode == "sign":
        step = 2.0 ** gears["trk"]["steps"][index][0]
        return SIGN_FACTOR * step * sigma + 1.0 / 12.0, sigma / (np.sqrt(2.0 / np.pi) * step)
    if index == 0:
        gain = POWER_FACTOR * abs(alpha) * 2.0 ** -MAG_TRK[index][0]
    else:
        gain = abs(alpha) * 2.0 ** -(MAG_TRK[index][0] + step_shift)
    proportional = gain * sigma ** 2 / (2.0 - gain)
    floor = SIGN_FACTOR * sigma
    if proportional >= floor:
        return proportional + 1.0 / 12.0, 1.0 / gain
    return floor + 1.0 / 12.0, sigma / np.sqrt(2.0 / np.pi)


def spur_weights(case, bank, samples=24):
    """Coefficient spur per LSB^2 of lane-independent error in each field."""
    rng = np.random.default_rng(gate.cm.seed_of("weights"))
    floor = 10 ** (cm.spur_analytic(case, bank)["spur_db"] / 10)
    weights = {}
    for field in cm.FIELDS:
        rise = []
        for _ in range(samples):
            moved = {f: np.asarray(bank[f], float).copy() for f in cm.FIELDS}
            moved[field] = moved[field] + 100.0 * rng.standard_normal(case.build.lanes)
            rise.append(10 ** (cm.spur_analytic(case, moved)["spur_db"] / 10) - floor)
        weights[field] = float(np.mean(rise)) / 1e4
    return weights


def main():
    parser = argparse.ArgumentParser(description="misadjustment of the tracking gear")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--case", default="band-8")
    parser.add_argument("--words", type=int, default=1 << 23)
    parser.add_argument("--model", default=os.path.join(gate.ROOT, "dv", "model", "chg_model.c"))
    args = parser.parse_args()

    os.makedirs(args.build_dir, exist_ok=True)
    driver = gate.build_driver(args.build_dir, args.model)
    gears = gate.PROPOSED
    spec = dict({s["name"]: s for s in gate.gate_cases()}[args.case])
    lanes, width, coef_w = gate.BUILDS[spec["build"]]

    # long record and its optimum
    spec["words"] = args.words
    case = gate.make_case(spec, args.words)
    lane_file = os.path.join(args.build_dir, f"misadjust-{args.case}.bin")
    samples, _, equations = gate.prepare(case, spec, lane_file)
    fixed_b = np.zeros(lanes) if case.signal.is_tone() else None
    optimum = cm.round_bank(cm.solve_bank(equations, case.build, fixed_b), case.build)

    # sensitivities on a periodic record of the same band
    periodic = dict(spec, words=4096, name=f"misadjust-{args.case}-periodic")
    periodic_case = gate.make_case(periodic, 4096)
    periodic_file = os.path.join(args.build_dir, f"misadjust-{args.case}-periodic.bin")
    _, _, periodic_equations = gate.prepare(periodic_case, periodic, periodic_file)
    periodic_optimum = cm.round_bank(cm.solve_bank(periodic_equations, periodic_case.build, fixed_b),
                                     periodic_case.build)
    alpha = sensitivities(driver, periodic, periodic_file, periodic_optimum, gears)

    weights = spur_weights(case, optimum)
    minimum = 10 ** (cm.spur_analytic(case, optimum)["spur_db"] / 10)
    period = (1 << gears["trk"]["block_log2"]) + 128
    for mode in ("sign", "magnitude"):
        track(driver, spec, lane_file, args.words, case, optimum, alpha, weights, minimum,
              period, gears, mode)


def track(driver, spec, lane_file, words, case, optimum, alpha, weights, minimum, period, gears,
          mode):
    """Tracking from the optimum in one mode, predicted against measured."""
    lanes, width, coef_w = gate.BUILDS[spec["build"]]
    writes = gate.gear_writes(tracking_only(gears), lanes, coef_w, width) + bank_writes(optimum, lanes)
    writes += [(gate.GEAR_ACQ + GEAR_MAG, mag_word(MAG_TRK)),
               (gate.GEAR_TRK + GEAR_MAG, mag_word(MAG_TRK))]
    blocks = run(driver, spec, lane_file, words, writes, True, mode == "magnitude")
    blocks = [b for b in blocks if b["verdict"] & gate.VERDICT_QUALIFIED]
    half = blocks[len(blocks) // 2:]

    # error noise from block-to-block differences, then predicted variance
    print(f"case {spec['name']}, {mode} mode: {len(blocks)} tracking blocks of {period} words, "
          f"optimum coefficient spur {10 * np.log10(minimum):.1f} dBc")
    predicted_excess = measured_excess = 0.0
    for index, field in enumerate(cm.FIELDS):
        errors = np.array([b["E" + field] for b in blocks], float)
        noise = np.std(np.diff(errors, axis=0)) / np.sqrt(2.0)
        step = (gears["trk"]["steps"][index][0] if mode == "sign" else MAG_TRK[index][0])
        if field == "B" and all(b["verdict"] & gate.VERDICT_B_FREEZE for b in blocks):
            sigma = float("inf")
            steady = 0.0
            tau = float("inf")
        else:
            sigma = noise / abs(alpha[field])
            step_shift = float(np.median([b["R"][index] for b in blocks]))
            steady, tau = predicted(mode, sigma, alpha[field], index, gears, step_shift)
        # variance reached from zero error after t blocks, at the middle of the window
        t = 0.75 * len(blocks)
        reached = steady * (1.0 - np.exp(-2.0 * t / tau)) if np.isfinite(tau) else 0.0
        values = np.array([b["A" + field] for b in half], float)
        offsets = values - np.asarray(optimum[field], float)[None, :]
        offsets -= offsets.mean(axis=1, keepdims=True)
        measured = float(np.mean(offsets ** 2))
        predicted_excess += weights[field] * reached
        measured_excess += weights[field] * measured
        print(f"  {field}: alpha {alpha[field]:8.3f}  noise {sigma:9.1f} LSB  "
              f"{'q' if mode == 'sign' else 'shift'} {step}  "
              f"tau {tau:7.0f} blocks  V_inf {steady:9.1f}  V_pred {reached:9.1f}  "
              f"V_meas {measured:9.1f} LSB^2  weight {weights[field]:.2e}")
    spurs = [10 ** (cm.spur_analytic(case, gate.bank_of(b, "A"))["spur_db"] / 10) for b in half]
    print(f"  excess spur predicted {10 * np.log10(predicted_excess + 1e-300):.1f} dBc, "
          f"from measured variance {10 * np.log10(measured_excess + 1e-300):.1f} dBc, "
          f"measured {10 * np.log10(max(np.mean(spurs) - minimum, 1e-300)):.1f} dBc")
    print(f"  misadjustment predicted {predicted_excess / minimum:.3g}, "
          f"measured {(np.mean(spurs) - minimum) / minimum:.3g} (coefficient level)")

if __name__ == "__main__":
    sys.exit(main())
