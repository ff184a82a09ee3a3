#!/usr/bin/env python3
# ============================================================================
# gate.py : closed-loop algorithm gate on the C model
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import json
import os
import subprocess
import sys
import time

import numpy as np

import convmodel as cm

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))

# register offsets, kept equal to the software header
CTRL = 0x008
CTRL_ENABLE = 0x1
CTRL_MAGNITUDE = 0x2
QUAL = 0x024
GUARD = 0x02C
FREEZE = 0x030
GEAR_ACQ = 0x040
GEAR_TRK = 0x060
BANK_SHADOW = 0x900

VERDICT_QUALIFIED = 0x040
VERDICT_B_FREEZE = 0x080
VERDICT_S_FREEZE = 0x100
VERDICT_REVERT = 0x400
VERDICT_B_ALT_HOLD = 0x1000
REASON_COHERENT = 0x020
STATUS_GEAR = 0x008

BUILDS = {"default": (8, 12, 18), "b2w14c20": (2, 14, 20), "b16w14c20": (16, 14, 20),
          "b2w8c14": (2, 8, 14), "b16w8c14": (16, 8, 14), "b4w14c20": (4, 14, 20)}

TAIL_WORDS = 1 << 16
# spur figure of an output without spur bins
NO_SPUR_DB = -2000.0
CONVERGE_WORDS = 1 << 21
SETTLE_DB = 1.0
# B of the cases without bandwidth mismatch, rms LSB from its least-squares
# value at C = 18, scaled with 2^(C - 18)
B_FIT_LSB = 64
# G of a lane with a gain step, from its least-squares value
GAIN_STEP_TOLERANCE = 0.001

# ============================================================================
# Gears
# ============================================================================

# Proposed defaults, equal to the reset values. Step bounds are (q_min,
# q_max, q_init) per field K, G, S, B. Guard bounds are multiples of
# LANES << (COEF_W - 1). A DEGEN_SHIFT of None takes the build's reset,
# 18 - 2*log2(LANES).
PROPOSED = {
    "acq": {"block_log2": 14, "up_run": 2, "leak": 0,
            "steps": [(2, 12, 8), (6, 11, 8), (6, 11, 7), (2, 11, 7)], "good": 4, "revert": 8},
    "trk": {"block_log2": 16, "up_run": 3, "leak": 0,
            "steps": [(0, 2, 2), (2, 6, 6), (3, 6, 6), (0, 3, 3)], "good": 4, "revert": 8},
    "acq_updates": 64, "revert_count": 4, "freeze": (10, 4, 10),
    "low_power": 4, "degen_shift": None, "coh_shift": 4, "mean_shift": 6,
}


def gear_writes(gears, lanes, coef_w, width):
    """Register writes of a gear set. Step exponents are given for COEF_W 18
    and eight lanes and move with COEF_W, because the mismatch in field LSB
    scales with it. The per-build offsets are those of the reset tables."""
    writes = []
    unit = lanes << (coef_w - 1)
    shift = coef_w - 18
    wide = lanes > 8
    for base, name in ((GEAR_ACQ, "acq"), (GEAR_TRK, "trk")):
        gear = gears[name]
        tracking = name == "trk"
        writes.append((base, gear["block_log2"] | (gear["up_run"] << 8) | (gear["leak"] << 16)))
        for field, bounds in enumerate(gear["steps"]):
            offset = [shift, shift, shift]
            if field == 0 and wide:
                offset = [o + k for o, k in zip(offset, (4, 3, 3) if tracking else (3, 0, 0))]
            if field == 2 and wide:
                offset[0] -= 2
            if field in (1, 2) and tracking and width >= 14 and lanes <= 4:
                offset[0] -= 2
            q_min, q_max, q_init = (min(max(q + o, 0), coef_w - 2)
                                    for q, o in zip(bounds, offset))
            writes.append((base + 4 + 4 * field, q_min | (q_max << 8) | (q_init << 16)))
        writes.append((base + 0x14, int(gear["good"] * unit) & 0xFFFFFFFF))
        writes.append((base + 0x18, int(gear["revert"] * unit) & 0xFFFFFFFF))
    writes.append((GUARD, gears["revert_count"] | (gears["acq_updates"] << 16)))
    writes.append((FREEZE, sum(value << (8 * index) for index, value in enumerate(gears["freeze"]))))
    degen_shift = gears.get("degen_shift")
    if degen_shift is None:
        degen_shift = 18 - 2 * (lanes.bit_length() - 1)
    writes.append((QUAL, (gears["low_power"] & 0x3F) | (degen_shift << 8)
                   | (gears["coh_shift"] << 16) | (gears["mean_shift"] << 24)))
    return writes


# ============================================================================
# Cases
# ============================================================================

def level_for(c_factor, width):
    """Noise level in dBFS whose mean-removed power sum has leading-one factor c."""
    return 10 * np.log10(c_factor * 2.0 ** (2 * width - 8) / (2.0 ** (2 * width - 3)))


TONE_LOW = "tone:%.10f" % (3297 / 65536)
TONE_HIGH = "tone:%.10f" % (28211 / 65536)

# main list, run at 2, 8 and 16 lanes; targets apply to every case
MAIN_CASES = (("flat373", {"signal": "noise:0:0.373@-16"}),
              ("flat115", {"signal": "noise:0:0.115@-16"}),
              ("low", {"signal": "noise:0:0.05@-16"}),
              ("band", {"signal": "noise:0.02:0.08@-16"}),
              ("mid", {"signal": "noise:0.15:0.35@-16"}),
              ("high", {"signal": "noise:0.40:0.48@-16"}),
              ("white", {"signal": "noise:0:0.5@-16"}),
              ("bw28", {"signal": "noise:0:0.28@-16", "mismatch_only": "bandwidth"}),
              ("bw45", {"signal": "noise:0:0.45@-16", "mismatch_only": "bandwidth"}),
              ("tone", {"signal": TONE_LOW + "@-1"}),
              ("tonehigh", {"signal": TONE_HIGH + "@-1"}),
              ("switch", {"signal": "noise:0:0.45@-16", "first": TONE_LOW + "@-1"}))

MAIN_BUILDS = ("b2w14c20", "default", "b16w14c20")


def tone_band(lanes, block_log2, seed, count=8, low=0.01, high=0.15, spacing=0.02):
    """Eight block-periodic tones of -15 dB in total (full scale / 8 rms), with
    their lane-rate aliases spacing apart from each other and from DC and
    the lane Nyquist rate."""
    rng = np.random.default_rng(cm.seed_of(seed))
    grid = lanes << block_log2
    alias = lambda freq: min(freq * lanes % 1.0, 1.0 - freq * lanes % 1.0)
    placed = []
    while len(placed) < count:
        freq = round((low + (high - low) * rng.uniform()) * grid) / grid
        if spacing <= alias(freq) <= 0.5 - spacing and \
                all(abs(alias(freq) - alias(other)) >= spacing for other in placed):
            placed.append(freq)
    level = -15.0 - 10.0 * np.log10(count)
    return ",".join(f"tone:{freq:.10f}@{level:.3f}" for freq in placed)


def gate_cases():
    cases = []
    for build in MAIN_BUILDS:
        lanes = BUILDS[build][0]
        for tag, spec in MAIN_CASES:
            cases.append(dict(spec, name=f"{tag}-{lanes}", build=build, expect="target"))
    cases.append({"name": "low14-2", "build": "b2w14c20", "signal": "noise:0:0.03@-16",
                  "expect": "target"})

    # B on a band centred on fs/4 without bandwidth mismatch, where the front
    # end's tilt alone makes B visible outside the pair sums
    for build in ("default", "b16w14c20"):
        lanes = BUILDS[build][0]
        cases.append({"name": f"midfit-{lanes}", "build": build, "signal": "noise:0.15:0.35@-16",
                      "mismatch_off": "bandwidth", "expect": "target", "b_fit": True})

    # One lane's gain off by 1% on matched lanes, which G must take alone, in
    # 2^10-word blocks with the gear change after 40 updates
    short_gears = [(GEAR_ACQ, 10 | 2 << 8), (GEAR_TRK, 10 | 2 << 8), (GUARD, 4 | 40 << 16)]
    for build, lane, gain in (("default", 5, 0.01), ("default", 2, -0.01),
                              ("b16w14c20", 11, -0.01), ("b2w14c20", 1, 0.01)):
        lanes = BUILDS[build][0]
        cases.append({"name": f"gainstep{gain * 100:+.0f}-{lanes}", "build": build,
                      "signal": tone_band(lanes, 10, f"gainstep{lanes}"), "mismatch_scale": 0.0,
                      "gain_step": (lane, gain), "writes": short_gears, "words": 1 << 16,
                      "expect": "gain_step"})

    # other builds
    for build in ("b2w8c14", "b16w8c14", "b4w14c20"):
        for tag, signal in (("band", "noise:0.02:0.08@-16"), ("low", "noise:0:0.05@-16"),
                            ("tone", TONE_LOW + "@-1")):
            cases.append({"name": f"{tag}-{build}", "build": build, "signal": signal})

    # input level sweep of the default build
    for level in (-30, -24, -20):
        cases.append({"name": f"level{level}", "build": "default",
                      "signal": f"noise:0.02:0.08@{level}"})
    for c_factor in (1.05, 1.3, 1.55, 1.8, 1.95):
        level = level_for(c_factor, 12)
        cases.append({"name": f"level-c{c_factor:.2f}", "build": "default",
                      "signal": f"noise:0.02:0.08@{level:.3f}"})
    cases.append({"name": "level-over", "build": "default", "signal": "noise:0.02:0.08@-11",
                  "expect": "report"})
    for level in (-30, -20, -10):
        cases.append({"name": f"tone{level}", "build": "default",
                      "signal": TONE_LOW + f"@{level}"})

    cases.append({"name": "plan-a-coherent", "build": "default", "mismatch_scale": 0.0,
                  "signal": "noise:0:0.5@-16,tone:0.0625@-26", "expect": "frozen"})
    # B is frozen on the low band, where G imitates it, and moves on the wide one
    for tag, band, expect in (("lowband", "noise:0:0.08@-16", "b_held"),
                              ("wideband", "noise:0:0.28@-16", "b_moves")):
        for preset in (512, -512):
            cases.append({"name": f"plan-c-{tag}-b{preset:+d}", "build": "default",
                          "mismatch_scale": 0.0, "signal": band, "preset_b": (3, preset),
                          "expect": expect})
    for tag, signal in (("band", "noise:0.02:0.08@-16"), ("low", "noise:0:0.05@-16"),
                        ("tone", TONE_LOW + "@-1")):
        cases.append({"name": f"long-{tag}-8", "build": "default", "signal": signal,
                      "words": 1 << 23})
    for level in (-30, level_for(1.95, 12)):
        cases.append({"name": f"long-level{level:.1f}", "build": "default",
                      "signal": f"noise:0.02:0.08@{level:.3f}", "words": 1 << 23})
    return cases


# Tones near fs/LANES and its non-zero multiples (design specification,
# sections 5.4 and 10). A lane sees a tone at d from such a multiple as a beat
# of LANES * d cycles per word, and every block mean keeps the beat's partial
# cycle, which K can take for an offset. The tones are placed by the beat's
# advance a per acquisition block period (N + 128 words). At a whole a every
# block sees the same partial cycle, which lacks a * 128 / (N + 128) cycles of
# a whole number. Lobe j peaks where that is close to j + 1/2, at
# a = 129 j + 64 for N = 2^14. An advance half a cycle off alternates the
# partial cycle from block to block, and a = 128.5 lies at the null between
# the first two lobes. The list is reported without a target.
NEAR_BUILDS = ("b2w8c14", "b2w14c20", "b4w14c20", "default", "b16w14c20")
NEAR_LOBES = 5
NEAR_LOBES_TWO_LANES = 9
NEAR_HALF_OFF_LOBES = 3
# distances inside the degenerate band, and a control far from any multiple
NEAR_INSIDE = (0.0002, 0.0004)
NEAR_FAR_BEAT = 0.3
NEAR_LEVEL_DBFS = -1
NEAR_DRAWS = ("kestrel", "plover", "linnet", "wagtail")
# Near fs/2 on two lanes K ends near the partial-cycle mean whatever the lane
# offsets, so the outcome against the uncorrected output depends on how far
# apart those offsets are and on the tone's phase at the block starts. Two
# lanes therefore get more draws, each with its own tone phase, the first
# four again with every offset set to lane 0's, and whole advances between
# the band edge (a = 14.5) and the first peak.
NEAR_DRAWS_TWO_LANES = NEAR_DRAWS + ("siskin", "dunlin", "redpoll", "whimbrel", "godwit",
                                     "shrike", "twite", "stonechat", "avocet", "bunting",
                                     "dipper", "fieldfare")
NEAR_EQUAL_OFFSETS = NEAR_DRAWS
NEAR_EDGE_ADVANCES = (16, 24, 32, 40, 48, 56)
# K is taken as lost where the offset part of the output spur falls by less
# than the requirements' 20 dB spur reduction. The least-squares K is no
# reference near fs/2, where S is unobservable and the fit ill-conditioned.
NEAR_OFFSET_DROP_DB = 20.0


def near_group(multiple, lanes):
    return "fs/2" if 2 * multiple == lanes else "m/L"


def near_multiples(lanes):
    return sorted({1, lanes // 2})


def near_freq(multiple, lanes, distance):
    """Tones lie below fs/2 and above the other multiples."""
    below = near_group(multiple, lanes) == "fs/2"
    return multiple / lanes + (-distance if below else distance)


def near_points(lanes):
    """(label, distance) of every tone near one multiple."""
    period = (1 << PROPOSED["acq"]["block_log2"]) + 128
    spacing = period // 128
    lobes = NEAR_LOBES_TWO_LANES if lanes == 2 else NEAR_LOBES
    peaks = [spacing * j + spacing // 2 for j in range(lobes)]
    advances = peaks + [peak + 0.5 for peak in peaks[:NEAR_HALF_OFF_LOBES]] + [spacing - 0.5]
    if lanes == 2:
        advances += list(NEAR_EDGE_ADVANCES)
    points = [(f"d{d:.4f}", d) for d in NEAR_INSIDE]
    points += [(f"a{a:g}", a / (lanes * period)) for a in sorted(advances)]
    return points + [("far", NEAR_FAR_BEAT / lanes)]


def near_cases():
    cases = []
    for build in NEAR_BUILDS:
        lanes = BUILDS[build][0]
        draws = [(draw, False) for draw in (NEAR_DRAWS_TWO_LANES if lanes == 2
                                            else NEAR_DRAWS[:2])]
        if lanes == 2:
            draws += [(draw, True) for draw in NEAR_EQUAL_OFFSETS]
        for multiple in near_multiples(lanes):
            for label, distance in near_points(lanes):
                freq = near_freq(multiple, lanes, distance)
                for draw, equal in draws:
                    tag = f"{draw}-equal" if equal else draw
                    case = {"name": f"near-{build}-{multiple}x-{label}-{tag}",
                            "build": build,
                            "signal": f"tone:{freq:.12f}@{NEAR_LEVEL_DBFS}",
                            "mismatch_seed": draw, "expect": "report",
                            "near": (multiple, label, distance)}
                    if lanes == 2:
                        case["signal_seed"] = f"{draw}-tone"
                    if equal:
                        case["equal_offsets"] = True
                    cases.append(case)
    return cases


def near_amplitude(build, freq):
    """Amplitude in LSB of a near tone after the nominal front end."""
    nominal = cm.Mismatch(*(np.zeros(1) for _ in range(4)))
    return np.sqrt(2.0 * cm.level_power(NEAR_LEVEL_DBFS, BUILDS[build][1])) \
        * float(np.abs(nominal.response(freq))[0, 0])


def partial_ratio(lanes, distance):
    """Largest block mean, over the tone's phase and against the tone's
    amplitude, that the beat of a near tone leaves in a lane over an
    acquisition block."""
    beat = lanes * distance
    block = 1 << PROPOSED["acq"]["block_log2"]
    return abs(np.sin(np.pi * beat * block)) / (block * np.sin(np.pi * beat))


def near_summary(results):
    """Every build and distance, the tones near fs/2 apart. Offset drop, lost
    K and the spur parts, those of the run with the least drop, leave out
    the runs with equal lane offsets, which have no offset spur to remove.
    The ceiling is the offset part left by a K error of the partial-cycle
    mean p in every lane, an alternating offset of amplitude p near fs/2 and
    one tone of amplitude p near the other multiples. On two lanes a run can
    end above the uncorrected spur where half the spread of the lane offsets
    is below p."""
    print("near multiples of fs/LANES, full-rate distance d, parts of the output spur in dBc "
          "before and after, offset drop in dB,")
    print("runs where K is lost, runs that end above the uncorrected spur and by how much, "
          "range of qualified blocks, highest image part after,")
    print("partial-cycle mean p in LSB, offset part ceiling and highest offset part after in dBc,")
    print("and the runs that end above the uncorrected spur among those whose lane offsets "
          "lie within 2 p and further apart")
    print(f"{'build':<10} {'near':<5} {'point':<7} {'d':>8} {'image':>13} {'offset':>13} "
          f"{'drop':>5} {'lost':>5} {'worse':>5} {'by':>5} {'qualified':>9} {'image':>6} "
          f"{'p':>6} {'ceil':>6} {'high':>6} {'close':>11} {'apart':>11}")
    for build in NEAR_BUILDS:
        lanes = BUILDS[build][0]
        if not any(r["build"] == build for r in results):
            continue
        for group in sorted({near_group(m, lanes) for m in near_multiples(lanes)}):
            last_lost = None
            seen = False
            for label, distance in near_points(lanes):
                rows = [r for r in results if r["build"] == build and r["near"][1] == label
                        and near_group(r["near"][0], lanes) == group]
                drawn = [r for r in rows if not r["equal_offsets"]]
                if not drawn:
                    print(f"{build:<10} {group:<5} {label:<7} {distance:8.5f}  no results")
                    continue
                seen = True
                after = lambda r, name: r["out_parts"]["after"][name]
                drop = [r["out_parts"]["before"]["offset_db"] - after(r, "offset_db")
                        for r in drawn]
                worst = drawn[int(np.argmin(drop))]
                part = lambda when, name: worst["out_parts"][when][name]
                lost = sum(value < NEAR_OFFSET_DROP_DB for value in drop)
                rise = [r["out_spur"]["after"] - r["out_spur"]["before"] for r in rows]
                worse = sum(value > 0 for value in rise)
                qualified = [r["qualified"] / r["blocks"] for r in rows]
                ratio = partial_ratio(lanes, distance)
                freq = near_freq(rows[0]["near"][0], lanes, distance)
                mean = near_amplitude(build, freq) * ratio
                ceiling = "-"
                if mean > 1e-9:
                    level = 20 * np.log10(ratio) + (10 * np.log10(2) if group == "fs/2" else 0.0)
                    ceiling = f"{level:.1f}"

                def split(close):
                    chosen = [value for value, r in zip(rise, rows)
                              if (r["offset_spread"] < 2 * mean) == close]
                    if not chosen:
                        return "-"
                    return f"{sum(v > 0 for v in chosen)}/{len(chosen)} {max(chosen):+5.1f}"

                if lost and label != "far":
                    last_lost = distance
                print(f"{build:<10} {group:<5} {label:<7} {distance:8.5f} "
                      f"{part('before', 'image_db'):6.1f} {part('after', 'image_db'):6.1f} "
                      f"{part('before', 'offset_db'):6.1f} {part('after', 'offset_db'):6.1f} "
                      f"{min(drop):5.1f} {lost:>2}/{len(drawn):<2} {worse:>2}/{len(rows):<2} "
                      f"{max(rise):5.1f} {min(qualified):4.2f}-{max(qualified):4.2f} "
                      f"{max(after(r, 'image_db') for r in rows):6.1f} {mean:6.2f} {ceiling:>6} "
                      f"{max(after(r, 'offset_db') for r in rows):6.1f} {split(True):>11} "
                      f"{split(False):>11}")
            if seen:
                edge = "none" if last_lost is None else f"{last_lost:.5f}"
                print(f"{build:<10} {group:<5} K lost out to d = {edge}")


def make_case(spec, words):
    lanes, width, coef_w = BUILDS[spec["build"]]
    build = cm.Build(lanes, width, coef_w)
    mismatch = cm.Mismatch.draw(spec.get("mismatch_seed", "kestrel"), lanes, width,
                                spec.get("mismatch_scale", 1.0))
    if spec.get("mismatch_only") == "bandwidth":
        mismatch.gain[:] = 0.0
        mismatch.offset[:] = 0.0
        mismatch.skew[:] = 0.0
    if spec.get("mismatch_off") == "bandwidth":
        mismatch.bandwidth[:] = 0.0
    if spec.get("equal_offsets"):
        mismatch.offset[:] = mismatch.offset[0]
    if "gain_step" in spec:
        lane, gain = spec["gain_step"]
        mismatch.gain[lane] = gain
    return cm.Case(build, mismatch, cm.Signal.parse(spec["signal"]), words,
                   spec.get("signal_seed", "heron"))


def first_part(spec, case):
    """Input of the first half of a switched case, same mismatch."""
    words = case.words // 2
    return cm.Case(case.build, case.mismatch, cm.Signal.parse(spec["first"]), words,
                   spec.get("signal_seed", "heron"))


# ============================================================================
# Runs
# ============================================================================

def build_driver(build_dir, model):
    tag = hashlib.sha256(os.path.abspath(model).encode()).hexdigest()[:8]
    binary = os.path.join(build_dir, f"gate_driver_{tag}")
    sources = [os.path.join(HERE, "gate_driver.c"), model]
    if not os.path.exists(binary) or any(os.path.getmtime(s) > os.path.getmtime(binary)
                                         for s in sources):
        subprocess.run(["gcc", "-std=c99", "-O2", "-Wall", "-Wextra",
                        "-I" + os.path.join(ROOT, "include"),
                        "-I" + os.path.join(ROOT, "dv", "model"),
                        "-o", binary] + sources + ["-lm"], check=True)
    return binary


def parse_blocks(text, lanes):
    blocks = []
    for line in text.splitlines():
        items = line.split()
        if not items or items[0] != "block":
            continue
        row = {"index": int(items[1]), "clock": int(items[3]), "verdict": int(items[5], 16),
               "metric": int(items[7]), "status": int(items[9], 16), "c": float(items[11]),
               "lag": int(items[13])}
        for prefix in "AN":
            for field in cm.FIELDS:
                at = items.index(prefix + field)
                row[prefix + field] = np.array(items[at + 1:at + 1 + lanes], dtype=np.int64)
        if "EK" in items:
            for field in cm.FIELDS:
                at = items.index("E" + field)
                row["E" + field] = np.array(items[at + 1:at + 1 + lanes], dtype=np.int64)
        if "R" in items:
            at = items.index("R")
            row["R"] = np.array(items[at + 1:at + 5], dtype=np.int64)
        blocks.append(row)
    return blocks


def bank_of(row, prefix):
    return {field: row[prefix + field] for field in cm.FIELDS}


def centred(values):
    values = np.asarray(values, float)
    return values - values.mean()


def field_error(bank, optimum, field):
    return float(np.sqrt(np.mean((centred(bank[field]) - centred(optimum[field])) ** 2)))


def prepare(case, spec, lane_file):
    """Lane file and the normal equations of the least-squares fit."""
    fit_file = lane_file[:-4] + ".fit.json"
    signature = json.dumps(spec, sort_keys=True) + str(case.words)
    if os.path.exists(fit_file) and os.path.exists(lane_file):
        with open(fit_file) as handle:
            saved = json.load(handle)
        if saved.get("signature") == signature and "equations" in saved:
            samples, over, _ = cm.read_lanes(lane_file)
            return samples, int(over.any(axis=1).sum()), \
                [(np.array(g), np.array(c)) for g, c in saved["equations"]]
    ideal = case.lane_samples()
    equations = cm.normal_equations(ideal, case.reference(), case.build)
    if "first" in spec:
        first = first_part(spec, case)
        ideal = np.concatenate([first.lane_samples(), ideal[first.words:]])
    samples, over = cm.quantize(ideal, case.build.width)
    cm.write_lanes(lane_file, samples, over, case.build.width)
    with open(fit_file, "w") as handle:
        json.dump({"signature": signature,
                   "equations": [(g.tolist(), c.tolist()) for g, c in equations]}, handle)
    return samples, int(over.any(axis=1).sum()), equations


def run_case(spec, args, driver, gears):
    lanes, width, coef_w = BUILDS[spec["build"]]
    words = spec.get("words", args.words)
    clocks = spec.get("clocks", words)
    case = make_case(spec, words)
    tag = spec["name"]
    lane_file = os.path.join(args.build_dir, f"{tag}.bin")
    out_file = os.path.join(args.build_dir, f"{tag}.out")
    started = time.time()

    # converter model and optimum, cached per case
    samples, overrange, equations = prepare(case, spec, lane_file)

    # engine
    writes = gear_writes(gears, lanes, coef_w, width) if gears else []
    writes += [tuple(write) for write in spec.get("writes", [])]
    if "preset_b" in spec:
        lane, value = spec["preset_b"]
        writes.append((BANK_SHADOW + 0x10 * lane + 12, value & 0xFFFFFFFF))
        writes.append((CTRL, 0x100))
    # magnitude mode is enabled by a CTRL write after the gear writes
    if args.magnitude:
        writes.append((CTRL, CTRL_ENABLE | CTRL_MAGNITUDE))
    command = [driver, str(lanes), str(width), str(coef_w), lane_file, "-x",
               "-n", str(clocks), "-o", out_file, "-t", str(TAIL_WORDS)]
    if not args.magnitude:
        command.append("-e")
    for addr, data in writes:
        command += ["-w", f"0x{addr:03x}=0x{data:08x}"]
    run = subprocess.run(command, capture_output=True, text=True, check=True)
    if run.stderr:
        print(run.stderr, file=sys.stderr)
    blocks = parse_blocks(run.stdout, lanes)
    tail, _, _ = cm.read_lanes(out_file)

    # least-squares B sensitivity of the input, D1 = R(0)(R(0) + R(2)) - 2 R(1)^2
    flat = (samples - samples.mean(axis=0)).reshape(-1).astype(float)
    rho = lambda lag: float(np.mean(flat[:-lag] * flat[lag:]) / np.mean(flat * flat))
    fit_sensitivity = 1.0 + rho(2) - 2.0 * rho(1) ** 2

    # qualified blocks and the B freeze
    qualified = [b for b in blocks if b["verdict"] & VERDICT_QUALIFIED]
    frozen_b = [b for b in qualified if b["verdict"] & VERDICT_B_FREEZE]
    frozen_s = [b for b in qualified if b["verdict"] & VERDICT_S_FREEZE]
    alt_held = [b for b in qualified if b["verdict"] & VERDICT_B_ALT_HOLD]
    final = bank_of(blocks[-1], "N")
    b_moved = any(np.any(b["NB"] != blocks[0]["AB"]) for b in blocks)

    # least-squares optimum, and the fit of K, G and S around the engine's B
    hold_b = case.signal.is_tone() or not b_moved
    full = cm.solve_bank(equations, case.build, np.zeros(lanes) if case.signal.is_tone() else None)
    optimum = cm.solve_bank(equations, case.build, final["B"].astype(float))
    reset = cm.zero_bank(lanes)
    if "preset_b" in spec:
        reset["B"][spec["preset_b"][0]] = spec["preset_b"][1]

    # coefficient spurs (no quantization) and output spurs
    # spur of the least-squares bank with one field taken from the engine
    field_spur = {}
    for name in cm.FIELDS:
        mixed = dict(full)
        mixed[name] = final[name] - np.mean(final[name]) + np.mean(full[name])
        field_spur[name] = cm.spur_analytic(case, mixed)["spur_db"]

    coef = {"before": cm.spur_analytic(case, reset)["spur_db"],
            "after": cm.spur_analytic(case, final)["spur_db"],
            "optimum": cm.spur_analytic(case, cm.round_bank(full, case.build))["spur_db"]}
    # The near list is measured windowed throughout, because its tones inside
    # the band and its far controls lie off the tail's bin grid, where a plain
    # transform leaks the tone into the offset and image bins.
    periodic = (case.signal.is_tone() or len(tail) % case.words == 0) \
        and "first" not in spec and "near" not in spec
    window = "rect" if periodic else "blackmanharris"
    segment = len(tail) * lanes if window == "rect" else 1 << 16
    first = clocks - 7 - len(tail)
    window_of = lambda start, count: np.take(samples, np.arange(start, start + count),
                                             axis=0, mode="wrap")
    segment_in = window_of(first, len(tail))
    opt_out, _ = cm.correct_fixed(window_of(first - 1, len(tail) + 2),
                                  cm.round_bank(full, case.build), case.build)
    opt_out = opt_out[1:-1]
    exact = 0
    for prefix in "AN":
        check, _ = cm.correct_fixed(window_of(clocks - 7 - 65, 66),
                                    bank_of(blocks[-1], prefix), case.build)
        exact = max(exact, int(np.all(check[1:-1] == tail[-64:], axis=1).sum()))
    measure = lambda out: cm.measure_spur(out, case.signal, segment, window)
    spur_out = {"before": measure(segment_in), "after": measure(tail), "optimum": measure(opt_out)}

    # convergence of the output-equivalent spur
    floor = 10 ** (spur_out["optimum"]["spur_db"] / 10) - 10 ** (coef["optimum"] / 10)
    floor = max(floor, 0.0)

    # output spur that the B left costs against the least-squares bank
    b_cost = 10 * np.log10((10 ** (cm.spur_analytic(case, optimum)["spur_db"] / 10) + floor)
                           / (10 ** (cm.spur_analytic(case, full)["spur_db"] / 10) + floor))
    track = []
    for row in blocks:
        value = 10 ** (cm.spur_analytic(case, bank_of(row, "A"))["spur_db"] / 10)
        track.append((row["clock"], 10 * np.log10(value + floor), 10 * np.log10(value)))
    track = np.array(track)
    quarter = max(1, len(track) // 4)
    steady = np.median(track[-quarter:, 1])
    steady_coef = np.median(track[-quarter:, 2])
    outside = np.nonzero(track[:, 1] > steady + 1.0)[0]
    converge = int(track[outside[-1] + 1, 0]) if len(outside) and outside[-1] + 1 < len(track) \
        else (int(track[0, 0]) if not len(outside) else None)
    # A tone's quantization error is periodic and correlated with its image,
    # so the bank partly cancels it and the computed curve, which adds the
    # two as powers, sits above the output. Tones are therefore measured on
    # the input corrected over 2^16 words with the bank active in each
    # block. A tone's spur keeps falling below the optimum, so it has settled
    # once every later block stays within SETTLE_DB of the higher of the
    # optimum and its own steady level.
    measured = None
    if case.signal.is_tone():
        measured = []
        for row in blocks:
            start = row["clock"] - 7
            out, _ = cm.correct_fixed(window_of(start - 1, TAIL_WORDS + 2), bank_of(row, "A"),
                                      case.build)
            measured.append(measure(out[1:-1])["spur_db"])
        measured = np.array(measured)
        level = max(spur_out["optimum"]["spur_db"], float(np.median(measured[-quarter:])))
        above = np.nonzero(measured > level + SETTLE_DB)[0]
        if not len(above):
            converge = int(track[0, 0])
        elif above[-1] + 1 < len(track):
            converge = int(track[above[-1] + 1, 0])
        else:
            converge = None
    outside_coef = np.nonzero(track[:, 2] > steady_coef + 1.0)[0]
    converge_coef = int(track[outside_coef[-1] + 1, 0]) \
        if len(outside_coef) and outside_coef[-1] + 1 < len(track) \
        else (int(track[0, 0]) if not len(outside_coef) else None)

    # Applied B directions against the rule of the specification. The
    # common-mode hold subtracts one value from every lane, so the rule is
    # checked between lanes: each lane that should rise must end above
    # every lane that should fall. The alternating hold moves lanes apart,
    # so its blocks are left out.
    rule_checked = rule_broken = 0
    for row in qualified:
        if row["verdict"] & (VERDICT_B_FREEZE | VERDICT_B_ALT_HOLD) or "EB" not in row:
            continue
        wanted = -np.sign(row["EB"])
        change = row["NB"] - row["AB"]
        rising, falling = change[wanted > 0], change[wanted < 0]
        if not len(rising) or not len(falling):
            continue
        rule_checked += len(rising) + len(falling)
        rule_broken += int(np.sum(rising <= falling.max()) + np.sum(falling >= rising.min()))

    metrics = {}
    for gear in (0, 1):
        values = [b["metric"] for b in qualified if ((b["status"] & STATUS_GEAR) != 0) == gear]
        if values:
            half = values[len(values) // 2:]
            metrics["acq" if gear == 0 else "trk"] = (float(np.median(half)), float(max(half)))

    result = {
        "name": tag, "build": spec["build"], "lanes": lanes, "signal": spec["signal"],
        "blocks": len(blocks), "qualified": len(qualified), "b_frozen": len(frozen_b),
        "s_frozen": len(frozen_s), "alt_held": len(alt_held),
        "interleave": {"optimum": cm.spur_analytic(case, full)["error_db"],
                       "after": cm.spur_analytic(case, final)["error_db"]},
        "overrange": overrange,
        "b_held": hold_b, "c": float(np.mean([b["c"] for b in blocks[1:]])),
        "reverts": sum(1 for b in blocks if b["verdict"] & VERDICT_REVERT),
        "coherent": sum(1 for b in blocks if b["verdict"] & REASON_COHERENT),
        "error": dict({f: field_error(final, optimum, f) for f in "KGS"},
                      B=field_error(final, full, "B")),
        "distance": dict({f: field_error(reset, optimum, f) for f in "KGS"},
                         B=field_error(reset, full, "B")),
        "b_cost": float(b_cost), "d1": fit_sensitivity, "field_spur": field_spur,
        "coef_spur": coef, "out_spur": {k: v["spur_db"] for k, v in spur_out.items()},
        "out_parts": {when: {k: spur_out[when][k] for k in ("image_db", "offset_db")}
                      for when in ("before", "after")},
        "near": spec.get("near"),
        "offset_spread": float(np.ptp(case.mismatch.offset)),
        "equal_offsets": spec.get("equal_offsets", False),
        "out_floor": spur_out["optimum"]["floor_db"],
        "steady": float(steady), "steady_coef": float(steady_coef),
        "measured_track": None if measured is None else [round(float(v), 2) for v in measured],
        "b_fit": spec.get("b_fit", False), "coef_w": coef_w,
        "converge": converge, "converge_coef": converge_coef,
        "seconds": round(time.time() - started, 1), "exact_words": exact, "metrics": metrics,
        "b_rule": (rule_checked, rule_broken),
        "gain_step": spec["gain_step"][0] if "gain_step" in spec else None,
        "final": {f: final[f].tolist() for f in cm.FIELDS},
        "optimum": {f: np.round(optimum[f], 2).tolist() for f in cm.FIELDS},
        "full": {f: np.round(full[f], 2).tolist() for f in cm.FIELDS},
    }
    if "preset_b" in spec:
        lane, value = spec["preset_b"]
        relative = [int(b["AB"][lane] - np.delete(b["AB"], lane).mean()) for b in blocks]
        result["b_track"] = relative[::max(1, len(relative) // 12)] + [relative[-1]]

        # mean B error of the preset lane against the others, and its z score
        toward = []
        for row in qualified:
            if "EB" in row and not row["verdict"] & VERDICT_B_FREEZE:
                excess = row["EB"][lane] - np.delete(row["EB"], lane).mean()
                toward.append(np.sign(value) * np.sign(excess))
        toward = np.array(toward, float)
        result["b_toward"] = (float(toward.mean()), float(toward.mean() * np.sqrt(len(toward))
                                                         / max(toward.std(), 1e-9)))
    return result


# ============================================================================
# Report
# ============================================================================

def gain_step_failures(result):
    """G of the stepped lane against the other lanes, held to GAIN_STEP_TOLERANCE
    of its least-squares value, and every other lane to the same of their mean."""
    failed = []
    lane = result["gain_step"]
    unit = 2.0 ** (result["coef_w"] + 1)
    final = np.array(result["final"]["G"], float) / unit
    full = np.array(result["full"]["G"], float) / unit
    others = np.delete(final, lane).mean()
    seen = final[lane] - others
    target = full[lane] - np.delete(full, lane).mean()
    result["gain_seen"] = (float(seen), float(target))
    if abs(seen - target) >= GAIN_STEP_TOLERANCE:
        failed.append("G of lane %d %.4f%% against the others, target %.4f%%"
                      % (lane, 100 * seen, 100 * target))
    spread = np.abs(np.delete(final, lane) - others).max()
    if spread >= GAIN_STEP_TOLERANCE:
        failed.append("G of a matched lane %.4f%% from the others" % (100 * spread))
    reduction = result["coef_spur"]["before"] - result["coef_spur"]["after"]
    if reduction < 20.0:
        failed.append("spur reduction %.1f dB" % reduction)
    return failed


def verdicts(result):
    """Failed checks of one case, empty when it passes."""
    failed = []
    if result["exact_words"] != 64:
        failed.append("output words differ from the lane filter")
    if result["b_rule"][1]:
        failed.append(f"{result['b_rule'][1]} B updates against the rule")
    expect = result.get("expect")
    if expect == "frozen":
        if result["qualified"] or any(any(result["final"][f]) for f in cm.FIELDS):
            failed.append("adaptation not frozen")
        return failed
    if expect == "b_moves":
        if not result["b_toward"][1] >= 3.0:
            failed.append("B not driven toward the others (z %.1f)" % result["b_toward"][1])
        return failed
    if expect == "b_held":
        if any(result["b_track"]) and result["b_track"][1:] != [result["b_track"][1]] * (len(result["b_track"]) - 1):
            failed.append("B moved while frozen")
        if result["b_frozen"] != result["qualified"]:
            failed.append("B frozen in %d of %d blocks" % (result["b_frozen"], result["qualified"]))
        return failed
    if expect == "report":
        return failed
    if expect == "gain_step":
        return failed + gain_step_failures(result)
    out = result["out_spur"]
    # An input that fills the band leaves no spur bins, so the interleaving
    # error against the lane-average reference is held to the same figure.
    if out["optimum"] < NO_SPUR_DB:
        error = result["interleave"]
        if error["after"] > error["optimum"] + 1.5:
            failed.append("interleaving error %.1f dB above the optimum"
                          % (error["after"] - error["optimum"]))
    elif out["after"] > out["optimum"] + 1.5:
        failed.append("spur %.1f dB above the optimum" % (out["after"] - out["optimum"]))
    if expect == "target" and (result["converge"] is None
                               or result["converge"] > CONVERGE_WORDS):
        failed.append("not settled in %d words" % CONVERGE_WORDS)
    if result["b_fit"]:
        bound = B_FIT_LSB << (result["coef_w"] - 18)
        if result["error"]["B"] > bound:
            failed.append("B %.0f LSB rms from its least-squares value, bound %d"
                          % (result["error"]["B"], bound))
    if "0.02:0.08" in result["signal"] and out["before"] - out["after"] < 20.0:
        failed.append("spur reduction %.1f dB" % (out["before"] - out["after"]))
    return failed


def print_row(r):
    err = r["error"]
    fmt = lambda v: "-" if v is None else f"{v / 2 ** 20:.2f}M"
    print(f"{r['name']:<24} {r['lanes']:>2} "
          f"K {err['K']:7.1f} G {err['G']:7.1f} S {err['S']:7.1f} B {err['B']:7.1f} | "
          f"coef {r['coef_spur']['before']:6.1f} {r['coef_spur']['after']:6.1f} "
          f"{r['coef_spur']['optimum']:6.1f} | out {r['out_spur']['before']:6.1f} "
          f"{r['out_spur']['after']:6.1f} {r['out_spur']['optimum']:6.1f} | "
          f"err {r['interleave']['after']:6.1f} {r['interleave']['optimum']:6.1f} | "
          f"t {fmt(r['converge'])} {fmt(r['converge_coef'])} | q {r['qualified']}/{r['blocks']} "
          f"frozen S {r['s_frozen']} B {r['b_frozen']} alt {r['alt_held']} "
          f"Bcost {r['b_cost']:.2f} D1 {r['d1']:.3f} c {r['c']:.2f}", flush=True)


def report(result):
    print_row(result)
    result["failed"] = verdicts(result)
    if result["expect"] == "report" and not result["failed"]:
        print("    reported, no target")
    else:
        print("    " + ("pass" if not result["failed"] else "FAIL: " + "; ".join(result["failed"])))
    if "b_track" in result:
        print("    B offset of the preset lane:", result["b_track"],
              "fraction toward zero %.3f, z %.2f" % result["b_toward"])
    out = result["out_spur"]
    error = result["interleave"]
    print(f"    interleaving error {error['after'] - error['optimum']:+.2f} dB against the optimum")
    print(f"    excess {out['after'] - out['optimum']:+.2f} dB, overrange words "
          f"{result['overrange']}, B rule {result['b_rule'][0] - result['b_rule'][1]}/"
          f"{result['b_rule'][0]}, exact words {result['exact_words']}/64, "
          f"metrics {result['metrics']}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="closed-loop gate of the C model")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--words", type=int, default=1 << 21)
    parser.add_argument("--only", default="", help="comma-separated case name prefixes")
    parser.add_argument("--gears", choices=("reset", "proposed"), default="proposed")
    parser.add_argument("--gear-json", help="gear set overriding the proposed one")
    parser.add_argument("--json", help="write every result here")
    parser.add_argument("--jobs", type=int, default=2, help="cases run at once")
    parser.add_argument("--magnitude", action="store_true", help="run the engine in magnitude mode")
    parser.add_argument("--near", action="store_true",
                        help="run the tones near multiples of fs/LANES in place of the gate list")
    parser.add_argument("--model", default=os.path.join(ROOT, "dv", "model", "chg_model.c"),
                        help="model source to link")
    args = parser.parse_args()

    os.makedirs(args.build_dir, exist_ok=True)
    driver = build_driver(args.build_dir, args.model)
    gears = None
    if args.gears == "proposed":
        gears = PROPOSED
        if args.gear_json:
            with open(args.gear_json) as handle:
                gears = json.load(handle)
    results = []
    passed = failed = 0
    prefixes = [p for p in args.only.split(",") if p]
    specs = [spec for spec in (near_cases() if args.near else gate_cases())
             if not prefixes or any(spec["name"].startswith(p) for p in prefixes)]
    # cases of 2^24 samples or more need several GB each and run one at a time
    heavy = lambda spec: spec.get("words", args.words) * BUILDS[spec["build"]][0] >= 1 << 24
    done = {}
    for workers, group in ((args.jobs, [s for s in specs if not heavy(s)]),
                           (1, [s for s in specs if heavy(s)])):
        with concurrent.futures.ProcessPoolExecutor(max_workers=workers) as pool:
            runs = [pool.submit(run_case, spec, args, driver, gears) for spec in group]
            for spec, run in zip(group, runs):
                done[spec["name"]] = run.result()
                print(f"  ran {spec['name']} in {done[spec['name']]['seconds']} s", flush=True)
    for spec in specs:
        result = done[spec["name"]]
        result["expect"] = spec.get("expect")
        report(result)
        passed += not result["failed"]
        failed += bool(result["failed"])
        print("    spur with one engine field in the least-squares bank: "
              + " ".join(f"{k} {v:.1f}" for k, v in result["field_spur"].items()))
        results.append(result)
    if args.near:
        near_summary(results)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1, default=float)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
