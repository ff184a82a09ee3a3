#!/usr/bin/env python3
# ============================================================================
# tb_optimum.py : least-squares figures of top-level test stimuli
# ============================================================================
"""Least-squares figures of two top-level test stimuli, computed apart from
the testbench and the design.

outlier  Matched lanes on first-order autoregressive noise (pole 0.9, rms
         FULL_SCALE/8), as the outlier test drives them. Prints the
         least-squares S difference of two lanes, free and with B held at
         given values, and the lane-to-lane pair error of given banks.
level    The loop test's stimulus (eight tones from 0.01 to 0.15 of the full
         rate, gain, offset and delay mismatch) on an 8-bit build. Prints the
         interleaving error before correction and with the rounded
         least-squares bank, against the rms level.
"""

import argparse
import sys
import zlib

import numpy as np

from convmodel import Build, correct_fixed, fit_optimum, quantize, round_bank

# ============================================================================
# Stimuli
# ============================================================================


def seed_of(name):
    return zlib.crc32(name.encode()) & 0x7FFFFFFF


def autoregressive(rng, samples, pole, rms):
    drive = rms * np.sqrt(1.0 - pole * pole) * rng.standard_normal(samples)
    series = np.empty(samples)
    state = rms * rng.standard_normal()
    for index in range(samples):
        state = pole * state + drive[index]
        series[index] = state
    return series


def lane_alias(freq, lanes):
    cycles = freq * lanes
    cycles -= np.floor(cycles)
    return 1.0 - cycles if cycles > 0.5 else cycles


# Tones placed as the testbench's add_band places them, each alias on a
# whole number of cycles per window.
def place_tones(rng, lanes, count, low, high, spacing, window):
    tones = []
    for _ in range(10000):
        if len(tones) == count:
            break
        freq = low + (high - low) * rng.uniform()
        cycles = freq * lanes
        cycles = np.floor(cycles) + np.floor((cycles - np.floor(cycles)) * window + 0.5) / window
        freq = cycles / lanes
        alias = lane_alias(freq, lanes)
        fits = spacing <= alias <= 0.5 - spacing
        for other in tones:
            if abs(alias - lane_alias(other, lanes)) < spacing:
                fits = False
        if fits:
            tones.append(freq)
    return np.array(tones)


def draw_within(rng, bound, count):
    magnitude = bound * (0.3 + 0.7 * rng.uniform(size=count))
    return np.where(rng.uniform(size=count) < 0.5, magnitude, -magnitude)


# ============================================================================
# Interleaving error
# ============================================================================

# Each lane fitted to a*x + b*x' + c over the ideal samples and their slope,
# as the testbench's lane fit does. Returns the lane-dependent error power
# and the signal power.
def interleaving_error(output, ideal, slope):
    lanes = output.shape[1]
    coef = np.empty((lanes, 3))
    power_x = power_d = cross_xd = 0.0
    for lane in range(lanes):
        x = ideal[:, lane] - ideal[:, lane].mean()
        d = slope[:, lane] - slope[:, lane].mean()
        y = output[:, lane]
        columns = np.column_stack([x, d])
        (a, b), *_ = np.linalg.lstsq(columns, y - y.mean(), rcond=None)
        c = y.mean() - a * ideal[:, lane].mean() - b * slope[:, lane].mean()
        coef[lane] = (a, b, c)
        power_x += np.mean(x * x) / lanes
        power_d += np.mean(d * d) / lanes
        cross_xd += np.mean(x * d) / lanes
    spread = coef - coef.mean(axis=0)
    error = np.mean(spread[:, 0] ** 2 * power_x + 2.0 * spread[:, 0] * spread[:, 1] * cross_xd
                    + spread[:, 1] ** 2 * power_d + spread[:, 2] ** 2)
    return error, power_x


# ============================================================================
# outlier
# ============================================================================

def lane_statistics(corrected):
    """Mean-removed lane power and the two pair products of a two-lane
    stream, per word."""
    y = corrected - corrected.mean(axis=0)
    power = np.mean(y * y, axis=0)
    pair_same = np.mean(y[:-1, 0] * y[:-1, 1])
    pair_next = np.mean(y[:-1, 1] * y[1:, 0])
    return power, pair_same, pair_next


def parse_bank(text):
    """'K0,G0,S0,B0/K1,G1,S1,B1' in field LSB."""
    lanes = [list(map(int, part.split(","))) for part in text.split("/")]
    return {name: np.array([lane[index] for lane in lanes], dtype=np.int64)
            for index, name in enumerate(("K", "G", "S", "B"))}


def command_outlier(args):
    build = Build(2, 14, 20)
    full_scale = 2.0 ** (build.width - 1)
    print(f"outlier: {build.lanes} lanes, {build.width} bits, {args.words} words, "
          f"pole {args.pole}, rms {full_scale / 8.0:.1f} LSB")
    differences = []
    held = []
    for draw in range(args.draws):
        rng = np.random.default_rng(seed_of(f"{args.seed}{draw}"))
        ideal = autoregressive(rng, args.words * build.lanes, args.pole, full_scale / 8.0)
        ideal = ideal.reshape(args.words, build.lanes)
        samples, _ = quantize(ideal, build.width)
        bank = fit_optimum(samples, ideal, build)
        differences.append(bank["S"][0] - bank["S"][1])
        if args.hold_b is not None:
            fixed = np.array(args.hold_b, dtype=float)
            bank = fit_optimum(samples, ideal, build, fixed_b=fixed)
            held.append(bank["S"][0] - bank["S"][1])
    differences = np.array(differences)
    print(f"outlier: least-squares S difference (lane 0 less lane 1) {differences.mean():+.1f} "
          f"LSB, rms over {args.draws} draws {differences.std():.1f} LSB, largest "
          f"{np.abs(differences).max():.1f} LSB")
    if held:
        held = np.array(held)
        print(f"outlier: with B held at {args.hold_b[0]}, {args.hold_b[1]} LSB the S difference "
              f"is {held.mean():+.1f} LSB (rms {held.std():.1f})")

    # pair error of each bank on one stretch of the input
    rng = np.random.default_rng(seed_of(args.seed))
    ideal = autoregressive(rng, args.words * build.lanes, args.pole, full_scale / 8.0)
    samples, _ = quantize(ideal.reshape(args.words, build.lanes), build.width)
    for text in args.bank:
        bank = parse_bank(text)
        corrected, _ = correct_fixed(samples, bank, build)
        power, pair_same, pair_next = lane_statistics(corrected.astype(float))
        print(f"outlier: bank {text}: power {power[0]:.1f} / {power[1]:.1f} LSB^2, pairs "
              f"{pair_same:.1f} / {pair_next:.1f} LSB^2, pair difference "
              f"{(pair_same - pair_next) / power.mean():+.6f} of the power")


# ============================================================================
# level
# ============================================================================

def loop_case(rng, build, rms, window):
    lanes = build.lanes
    full_scale = 2.0 ** (build.width - 1)
    freqs = place_tones(rng, lanes, 8, 0.01, 0.15, 0.02, window)
    amps = np.full(len(freqs), rms * np.sqrt(2.0 / len(freqs)))
    phases = 2.0 * np.pi * rng.uniform(size=len(freqs))
    gain = 1.0 + draw_within(rng, 0.01, lanes)
    offset = draw_within(rng, 0.0025 * full_scale, lanes)
    skew = draw_within(rng, 0.004, lanes)
    time = (np.arange(window)[:, None] * lanes + np.arange(lanes)[None, :]).astype(float)
    ideal = np.zeros((window, lanes))
    slope = np.zeros((window, lanes))
    value = np.zeros((window, lanes))
    for freq, amp, phase in zip(freqs, amps, phases):
        angle = 2.0 * np.pi * freq * time + phase
        ideal += amp * np.sin(angle)
        slope += amp * 2.0 * np.pi * freq * np.cos(angle)
        value += amp * np.sin(angle + 2.0 * np.pi * freq * skew[None, :])
    samples, _ = quantize(gain[None, :] * value + offset[None, :], build.width)
    return samples, ideal, slope


def command_level(args):
    window = 1 << args.log2
    for lanes in args.lanes:
        build = Build(lanes, 8, 14)
        full_scale = 2.0 ** (build.width - 1)
        print(f"level: {lanes} lanes, 8 bits, {window} words, {args.draws} draws")
        print(f"{'rms/FS':>8} {'dB':>7} {'before':>8} {'optimum':>8} {'margin':>8} {'worst':>8}")
        for level in args.levels:
            rms = full_scale * 10.0 ** (level / 20.0)
            margins = []
            before_all = []
            after_all = []
            for draw in range(args.draws):
                rng = np.random.default_rng(seed_of(f"{args.seed}{lanes}{draw}"))
                samples, ideal, slope = loop_case(rng, build, rms, window)
                before, signal = interleaving_error(samples.astype(float), ideal, slope)
                bank = round_bank(fit_optimum(samples, ideal, build), build)
                corrected, _ = correct_fixed(samples, bank, build)
                after, _ = interleaving_error(corrected.astype(float), ideal, slope)
                before_all.append(10.0 * np.log10(before / signal))
                after_all.append(10.0 * np.log10(after / signal))
                margins.append(before_all[-1] - after_all[-1])
            print(f"{rms / full_scale:8.4f} {level:7.1f} {np.mean(before_all):8.1f} "
                  f"{np.mean(after_all):8.1f} {np.mean(margins):8.1f} {np.min(margins):8.1f}")


# ============================================================================
# Command line
# ============================================================================

def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)

    outlier = commands.add_parser("outlier")
    outlier.add_argument("--words", type=int, default=61 * ((1 << 11) + 128))
    outlier.add_argument("--pole", type=float, default=0.9)
    outlier.add_argument("--draws", type=int, default=8)
    outlier.add_argument("--seed", default="tansy")
    outlier.add_argument("--hold-b", type=int, nargs=2)
    outlier.add_argument("--bank", action="append", default=[])

    level = commands.add_parser("level")
    level.add_argument("--lanes", type=int, nargs="+", default=[2, 16])
    level.add_argument("--levels", type=float, nargs="+",
                       default=[-18.0, -15.0, -12.0, -10.0, -9.0, -8.0, -7.0, -6.0])
    level.add_argument("--log2", type=int, default=10)
    level.add_argument("--draws", type=int, default=16)
    level.add_argument("--seed", default="level")

    args = parser.parse_args(argv)
    if args.command == "outlier":
        command_outlier(args)
    else:
        command_level(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
