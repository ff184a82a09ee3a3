#!/usr/bin/env python3
# ============================================================================
# convmodel.py : interleaved converter model, optimum and spurs
# ============================================================================
"""Time-interleaved converter model for the calibration engine.

Lane sample files
  Binary (default, suffix other than .txt): a 16-byte header of the magic
  'CHGL', then little-endian uint16 version (1), lanes, width and flags (0)
  and a uint32 word count. Each word follows as LANES int16 samples, lane 0
  first, and one uint16 overrange mask (bit m for lane m).
  Text (suffix .txt): a first line 'chg-lanes LANES WIDTH WORDS', then one
  line per word holding the overrange mask in hexadecimal and the LANES
  samples in decimal, lane 0 first.
  Corrected output files use the same layout, the mask then holding tuser.

Signals
  A signal is a comma-separated list of components, each optionally followed
  by '@LEVEL' in dBFS (power relative to a full-scale sine):
    noise:F1:F2   Gaussian noise, flat from F1 to F2 of the full rate
    tone:F        sine at F of the full rate, snapped to the record's grid
  Example: noise:0.02:0.08@-16  or  noise:0:0.5@-16,tone:0.0625@-26

Seeds are readable words hashed to integers (SHA-256, first 8 bytes).
"""

import argparse
import hashlib
import json
import struct
import sys
from dataclasses import dataclass, field

import numpy as np
import scipy.fft
import scipy.linalg
import scipy.signal

# ============================================================================
# Formats and constants
# ============================================================================

MAGIC = b"CHGL"
FILE_VERSION = 1
HEADER = struct.Struct("<4sHHHHI")

GAIN_RANGE = 0.01
OFFSET_RANGE = 0.005
SKEW_RANGE = 0.003
BANDWIDTH_RANGE = 0.03
FRONT_END_BANDWIDTH = 0.5

FIELDS = ("K", "G", "S", "B")


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


@dataclass
class Build:
    lanes: int = 8
    width: int = 12
    coef_w: int = 18

    @property
    def k_frac(self):
        return self.coef_w - self.width + 4

    @property
    def tap_frac(self):
        return self.coef_w + 1

    def scale(self, name):
        return 2.0 ** (self.k_frac if name == "K" else self.tap_frac)


# ============================================================================
# Mismatch
# ============================================================================

@dataclass
class Mismatch:
    gain: np.ndarray
    offset: np.ndarray
    skew: np.ndarray
    bandwidth: np.ndarray
    front_end: float = FRONT_END_BANDWIDTH

    @classmethod
    def draw(cls, name, lanes, width, scale=1.0, front_end=FRONT_END_BANDWIDTH):
        rng = np.random.default_rng(seed_of(name))
        full_scale = 2.0 ** width
        gain = rng.uniform(-GAIN_RANGE, GAIN_RANGE, lanes) * scale
        offset = rng.uniform(-OFFSET_RANGE, OFFSET_RANGE, lanes) * full_scale * scale
        skew = rng.uniform(-SKEW_RANGE, SKEW_RANGE, lanes) * scale
        bandwidth = rng.uniform(-BANDWIDTH_RANGE, BANDWIDTH_RANGE, lanes) * scale
        return cls(gain, offset, skew, bandwidth, front_end)

    @property
    def lanes(self):
        return len(self.gain)

    def response(self, freq):
        """Complex response of every lane at full-rate frequencies, shape (lanes, F)."""
        freq = np.atleast_1d(np.asarray(freq, dtype=float))
        corner = self.front_end * (1.0 + self.bandwidth[:, None])
        low_pass = 1.0 / (1.0 + 1j * freq[None, :] / corner)
        delay = np.exp(2j * np.pi * freq[None, :] * self.skew[:, None])
        return (1.0 + self.gain[:, None]) * low_pass * delay

    def table(self):
        rows = []
        for lane in range(self.lanes):
            rows.append({"lane": lane,
                         "gain": self.gain[lane],
                         "offset_lsb": self.offset[lane],
                         "skew": self.skew[lane],
                         "bandwidth": self.bandwidth[lane]})
        return rows


# ============================================================================
# Signals
# ============================================================================

@dataclass
class Component:
    kind: str
    low: float
    high: float
    level: float


@dataclass
class Signal:
    components: list = field(default_factory=list)

    @classmethod
    def parse(cls, text, default_level=-16.0):
        components = []
        for item in text.split(","):
            spec, _, level = item.partition("@")
            parts = spec.split(":")
            level = float(level) if level else default_level
            if parts[0] == "noise" and len(parts) == 3:
                components.append(Component("noise", float(parts[1]), float(parts[2]), level))
            elif parts[0] == "tone" and len(parts) == 2:
                components.append(Component("tone", float(parts[1]), float(parts[1]), level))
            else:
                raise ValueError(f"bad signal component '{item}'")
        return cls(components)

    def bands(self):
        """Occupied frequency intervals of the full rate."""
        return [(c.low, c.high) for c in self.components]

    def is_tone(self):
        return all(c.kind == "tone" for c in self.components)


def level_power(level, width):
    return 2.0 ** (2 * (width - 1)) / 2.0 * 10.0 ** (level / 10.0)


def snap(freq, samples):
    return round(freq * samples) / samples


def band_bins(component, samples):
    first = max(1, int(np.ceil(component.low * samples - 1e-9)))
    last = min(samples // 2 - 1, int(np.floor(component.high * samples + 1e-9)))
    return np.arange(first, last + 1)


# ============================================================================
# Lane samples
# ============================================================================

@dataclass
class Case:
    build: Build
    mismatch: Mismatch
    signal: Signal
    words: int
    signal_seed: str

    @property
    def samples(self):
        return self.words * self.build.lanes

    def components(self):
        """Sinusoid list (frequency, complex amplitude) of the ideal input."""
        rng = np.random.default_rng(seed_of(self.signal_seed))
        total = self.samples
        freqs, amps = [], []
        for comp in self.signal.components:
            power = level_power(comp.level, self.build.width)
            if comp.kind == "tone":
                freq = snap(comp.low, total)
                phase = rng.uniform(0.0, 2.0 * np.pi)
                freqs.append(np.array([freq]))
                amps.append(np.array([np.sqrt(2.0 * power) * np.exp(1j * phase)]))
            else:
                bins = band_bins(comp, total)
                coef = rng.standard_normal(len(bins)) + 1j * rng.standard_normal(len(bins))
                coef *= np.sqrt(2.0 * power / np.sum(np.abs(coef) ** 2))
                freqs.append(bins / total)
                amps.append(coef)
        return np.concatenate(freqs), np.concatenate(amps)

    def lane_samples(self, response=None, offset=None):
        """Unquantized samples in LSB, shape (words, lanes)."""
        lanes = self.build.lanes
        words = self.words
        total = self.samples
        freqs, amps = self.components()
        if response is None:
            response = self.mismatch.response(freqs)
            offset = self.mismatch.offset
        out = np.empty((words, lanes))
        index = np.rint(freqs * total).astype(np.int64)
        for lane in range(lanes):
            weight = amps * response[lane] * np.exp(2j * np.pi * freqs * lane)

            # fold onto the lane's own grid, then one inverse transform
            folded_re = np.bincount(index % words, weights=weight.real, minlength=words)
            folded_im = np.bincount(index % words, weights=weight.imag, minlength=words)
            series = scipy.fft.ifft(folded_re + 1j * folded_im, workers=2) * words
            out[:, lane] = series.real + offset[lane]
        return out

    def reference(self):
        """Lane-average behavior, the target of the least-squares fit."""
        freqs, _ = self.components()
        average = np.mean(self.mismatch.response(freqs), axis=0)
        lanes = self.build.lanes
        response = np.repeat(average[None, :], lanes, axis=0)
        offset = np.full(lanes, np.mean(self.mismatch.offset))
        return self.lane_samples(response, offset)


def quantize(values, width):
    top = 2 ** (width - 1)
    rounded = np.floor(values + 0.5)
    over = (rounded > top - 1) | (rounded < -top)
    return np.clip(rounded, -top, top - 1).astype(np.int64), over


# ============================================================================
# Files
# ============================================================================

def write_lanes(path, samples, over, width):
    words, lanes = samples.shape
    mask = (over.astype(np.uint32) << np.arange(lanes, dtype=np.uint32)).sum(axis=1)
    if str(path).endswith(".txt"):
        with open(path, "w") as handle:
            handle.write(f"chg-lanes {lanes} {width} {words}\n")
            for word in range(words):
                handle.write(f"{mask[word]:04x} " + " ".join(map(str, samples[word])) + "\n")
        return
    record = np.empty((words, lanes + 1), dtype="<i2")
    record[:, :lanes] = samples
    record[:, lanes] = mask.astype(np.uint16).view(np.int16)
    with open(path, "wb") as handle:
        handle.write(HEADER.pack(MAGIC, FILE_VERSION, lanes, width, 0, words))
        handle.write(record.tobytes())


def read_lanes(path):
    if str(path).endswith(".txt"):
        with open(path) as handle:
            tag, lanes, width, words = handle.readline().split()
            if tag != "chg-lanes":
                raise ValueError(f"{path}: not a lane file")
            lanes, width, words = int(lanes), int(width), int(words)
            table = np.loadtxt(handle, dtype=str, ndmin=2)
        samples = table[:, 1:].astype(np.int64)
        mask = np.array([int(x, 16) for x in table[:, 0]], dtype=np.int64)
    else:
        with open(path, "rb") as handle:
            magic, version, lanes, width, _, words = HEADER.unpack(handle.read(HEADER.size))
            if magic != MAGIC or version != FILE_VERSION:
                raise ValueError(f"{path}: not a lane file")
            record = np.frombuffer(handle.read(), dtype="<i2").reshape(-1, lanes + 1)
        samples = record[:words, :lanes].astype(np.int64)
        mask = record[:words, lanes].view(np.uint16).astype(np.int64)
    over = ((mask[:, None] >> np.arange(lanes)) & 1).astype(bool)
    return samples, over, width


# ============================================================================
# Correction
# ============================================================================

def neighbors(samples, circular=True):
    flat = samples.reshape(-1)
    if circular:
        prev = np.roll(flat, 1)
        nxt = np.roll(flat, -1)
    else:
        prev = np.concatenate(([0], flat[:-1]))
        nxt = np.concatenate((flat[1:], [0]))
    return prev.reshape(samples.shape), nxt.reshape(samples.shape)


def correct_fixed(samples, bank, build, circular=False):
    """Bit-exact lane filter on integer samples, bank as integers."""
    prev, nxt = neighbors(samples, circular)
    tf = build.tap_frac
    k = np.asarray(bank["K"], dtype=np.int64)
    g = np.asarray(bank["G"], dtype=np.int64)
    s = np.asarray(bank["S"], dtype=np.int64)
    b = np.asarray(bank["B"], dtype=np.int64)
    acc = (samples << tf) + g * samples + s * (nxt - prev) + b * (nxt + prev) \
        - (k << (build.width - 3))
    quotient = acc >> tf
    rest = acc - (quotient << tf)
    half = 1 << (tf - 1)
    quotient += (rest > half) | ((rest == half) & ((quotient & 1) == 1))
    top = 2 ** (build.width - 1)
    saturated = (quotient > top - 1) | (quotient < -top)
    return np.clip(quotient, -top, top - 1), saturated


def zero_bank(lanes):
    return {name: np.zeros(lanes) for name in FIELDS}


def round_bank(bank, build):
    top = 2 ** (build.coef_w - 1)
    return {name: np.clip(np.rint(bank[name]), -top, top - 1).astype(np.int64)
            for name in FIELDS}


# ============================================================================
# Least-squares optimum
# ============================================================================

def normal_equations(samples, reference, build):
    """Per-lane normal equations of the fit of the corrected lane to the
    reference, columns x, x_n - x_p, x_n + x_p and -1."""
    prev, nxt = neighbors(samples)
    equations = []
    for lane in range(build.lanes):
        x = samples[:, lane]
        columns = np.column_stack([x, nxt[:, lane] - prev[:, lane],
                                   nxt[:, lane] + prev[:, lane], -np.ones_like(x)])
        target = reference[:, lane] - x
        equations.append((columns.T @ columns, columns.T @ target))
    return equations


def solve_bank(equations, build, fixed_b=None):
    """Least-squares bank in field LSB. With fixed_b, B is held at those
    values (field LSB) and the other fields are fitted around it."""
    bank = zero_bank(build.lanes)
    for lane, (gram, cross) in enumerate(equations):
        gram = np.asarray(gram, float)
        cross = np.asarray(cross, float)
        if fixed_b is None:
            solution = scipy.linalg.solve(gram, cross, assume_a="pos")
        else:
            b = fixed_b[lane] / build.scale("B")
            keep = [0, 1, 3]
            reduced = cross[keep] - gram[keep, 2] * b
            solution = np.insert(scipy.linalg.solve(gram[np.ix_(keep, keep)], reduced,
                                                    assume_a="pos"), 2, b)
        for index, name in enumerate(("G", "S", "B", "K")):
            bank[name][lane] = solution[index] * build.scale(name)
    return bank


def fit_optimum(samples, reference, build, fixed_b=None):
    """Per-lane fit of (G, S, B, K) so that the corrected lane matches the
    reference. With fixed_b, B is held at those values (field LSB)."""
    return solve_bank(normal_equations(samples, reference, build), build, fixed_b)


def b_sensitivity(samples):
    """D / ((LANES - 1) * P^2) from the sample statistics (design.rst 5.3)."""
    words, lanes = samples.shape
    flat = (samples - samples.mean(axis=0)).reshape(-1)
    power = np.mean(flat * flat)

    def rho(lag):
        return np.mean(flat[:-lag] * flat[lag:]) / power

    return rho(lanes - 1) + rho(lanes + 1) - 2.0 * rho(lanes) * rho(1)


# ============================================================================
# Spur measurement
# ============================================================================

def fold(bins, samples):
    bins = np.mod(bins, samples)
    return np.where(bins > samples // 2, samples - bins, bins)


def spur_sets(signal, lanes, samples, guard):
    """Bin masks of the signal, the interleaving images and the offset tones."""
    count = samples // 2 + 1
    sig = np.zeros(count, bool)
    image = np.zeros(count, bool)
    offset = np.zeros(count, bool)
    for comp in signal.components:
        if comp.kind == "tone":
            centre = int(round(comp.low * samples))
            bins = np.array([centre])
        else:
            bins = np.arange(int(np.floor(comp.low * samples)),
                             int(np.ceil(comp.high * samples)) + 1)
        sig[np.clip(bins, 0, count - 1)] = True
        for k in range(1, lanes):
            shift = k * samples // lanes
            image[fold(shift + bins, samples)] = True
            image[fold(shift - bins, samples)] = True
    for k in range(1, lanes):
        offset[fold(k * samples // lanes, samples)] = True
    if guard:
        kernel = np.ones(2 * guard + 1)
        grow = lambda mask: np.convolve(mask, kernel, mode="same") > 0
        sig, image, offset = grow(sig), grow(image), grow(offset)
    dc = np.zeros(count, bool)
    dc[:guard + 1] = True
    taken = sig | dc
    return sig, image & ~taken & ~offset, offset & ~taken, ~(sig | image | offset | dc)


def one_sided_power(series, segment, window):
    """One-sided power per bin, summing to the mean square of the series."""
    if window == "rect" and segment == len(series):
        spectrum = np.abs(scipy.fft.rfft(series, workers=2)) ** 2 / len(series) ** 2
        spectrum[1:(len(series) + 1) // 2] *= 2.0
        return spectrum
    _, psd = scipy.signal.welch(series, fs=1.0, window=window if window != "rect" else "boxcar",
                                nperseg=segment, noverlap=segment // 2 if window != "rect" else 0,
                                detrend=False, scaling="density")
    return psd / segment


def measure_spur(output, signal, segment=None, window="rect"):
    """Interleaving spur of a (words, lanes) output against its signal."""
    words, lanes = output.shape
    series = np.asarray(output, dtype=float).reshape(-1)
    segment = segment or len(series)
    power = one_sided_power(series, segment, window)
    guard = 0 if window == "rect" else 4
    sig, image, offset, free = spur_sets(signal, lanes, segment, guard)
    signal_power = power[sig].sum()
    result = {"signal": signal_power,
              "image_db": 10 * np.log10(power[image].sum() / signal_power + 1e-300),
              "offset_db": 10 * np.log10(power[offset].sum() / signal_power + 1e-300),
              "spur_db": 10 * np.log10((power[image].sum() + power[offset].sum())
                                       / signal_power + 1e-300)}
    if free.any():
        floor = np.median(power[free]) * (image.sum() + offset.sum())
        result["floor_db"] = 10 * np.log10(floor / signal_power + 1e-300)
    else:
        result["floor_db"] = float("nan")
    return result


def spur_analytic(case, bank, points=2048):
    """Expected spur of a bank from the lane responses, without quantization."""
    build = case.build
    lanes = build.lanes
    mismatch = case.mismatch
    k = np.asarray(bank["K"], float) / build.scale("K")
    g = np.asarray(bank["G"], float) / build.scale("G")
    s = np.asarray(bank["S"], float) / build.scale("S")
    b = np.asarray(bank["B"], float) / build.scale("B")

    # frequency grid and weights of every component
    freqs, weights = [], []
    for comp in case.signal.components:
        power = level_power(comp.level, build.width)
        if comp.kind == "tone":
            freqs.append(np.array([snap(comp.low, case.samples)]))
            weights.append(np.array([power]))
        else:
            edges = np.linspace(comp.low, comp.high, points + 1)
            freqs.append(0.5 * (edges[1:] + edges[:-1]))
            weights.append(np.full(points, power / points))
    freqs = np.concatenate(freqs)
    weights = np.concatenate(weights)

    # corrected lane responses and their image amplitudes
    response = mismatch.response(freqs)
    before = np.roll(response, 1, axis=0) * np.exp(-2j * np.pi * freqs)[None, :]
    after = np.roll(response, -1, axis=0) * np.exp(2j * np.pi * freqs)[None, :]
    corrected = ((1 + g)[:, None] * response + (b - s)[:, None] * before
                 + (b + s)[:, None] * after)
    images = np.fft.fft(corrected, axis=0) / lanes
    signal_power = np.sum(np.abs(images[0]) ** 2 * weights)

    def inside(where):
        hits = [(where >= low) & (where <= high) for low, high in case.signal.bands()]
        return np.any(hits, axis=0)

    image_power = error_power = 0.0
    for idx in range(1, lanes):
        where = np.mod(freqs + idx / lanes, 1.0)
        where = np.where(where > 0.5, 1.0 - where, where)
        keep = ~inside(where)
        image_power += np.sum(np.abs(images[idx]) ** 2 * weights * keep)
        error_power += np.sum(np.abs(images[idx]) ** 2 * weights)

    # residual offsets
    residual = ((1 + g) * mismatch.offset + (b - s) * np.roll(mismatch.offset, 1)
                + (b + s) * np.roll(mismatch.offset, -1) - k)
    tones = np.fft.fft(residual) / lanes
    where = np.arange(1, lanes) / lanes
    where = np.where(where > 0.5, 1.0 - where, where)
    offset_power = np.sum(np.abs(tones[1:]) ** 2 * ~inside(where))
    # interleaving error against the lane-average response, inside the bands too
    error_power += np.sum(np.abs(tones[1:]) ** 2)
    return {"error_db": 10 * np.log10(error_power / signal_power + 1e-300),
            "image_db": 10 * np.log10(image_power / signal_power + 1e-300),
            "offset_db": 10 * np.log10(offset_power / signal_power + 1e-300),
            "spur_db": 10 * np.log10((image_power + offset_power) / signal_power + 1e-300)}


# ============================================================================
# Command line
# ============================================================================

def case_arguments(parser):
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--width", type=int, default=12)
    parser.add_argument("--coef-width", type=int, default=18)
    parser.add_argument("--words", type=int, default=1 << 21)
    parser.add_argument("--signal", default="noise:0.02:0.08@-16")
    parser.add_argument("--signal-seed", default="heron")
    parser.add_argument("--mismatch-seed", default="kestrel")
    parser.add_argument("--mismatch-scale", type=float, default=1.0,
                        help="0 gives matched lanes")
    parser.add_argument("--front-end", type=float, default=FRONT_END_BANDWIDTH,
                        help="nominal 3-dB bandwidth, fraction of the full rate")


def case_from(args):
    build = Build(args.lanes, args.width, args.coef_width)
    mismatch = Mismatch.draw(args.mismatch_seed, args.lanes, args.width,
                             args.mismatch_scale, args.front_end)
    return Case(build, mismatch, Signal.parse(args.signal), args.words, args.signal_seed)


def bank_json(bank):
    return {name: [float(v) for v in bank[name]] for name in FIELDS}


def command_lanes(args):
    case = case_from(args)
    samples, over = quantize(case.lane_samples(), case.build.width)
    write_lanes(args.output, samples, over, case.build.width)
    print(f"{args.output}: {case.words} words, {case.build.lanes} lanes, "
          f"{int(over.any(axis=1).sum())} words with overrange")


def command_fit(args):
    case = case_from(args)
    samples = case.lane_samples()
    fixed = np.zeros(case.build.lanes) if args.fix_b else None
    bank = fit_optimum(samples, case.reference(), case.build, fixed)
    result = {"bank": bank_json(bank),
              "spur": spur_analytic(case, bank),
              "spur_rounded": spur_analytic(case, round_bank(bank, case.build)),
              "spur_before": spur_analytic(case, zero_bank(case.build.lanes)),
              "b_sensitivity": b_sensitivity(samples),
              "mismatch": case.mismatch.table()}
    text = json.dumps(result, indent=1, default=float)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text + "\n")
    else:
        print(text)


def command_spur(args):
    samples, _, _ = read_lanes(args.file)
    signal = Signal.parse(args.signal)
    if args.skip:
        samples = samples[args.skip:]
    segment = args.segment or samples.size
    result = measure_spur(samples, signal, segment, args.window)
    print(json.dumps(result, default=float))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)

    lanes = commands.add_parser("lanes", help="write quantized lane samples")
    case_arguments(lanes)
    lanes.add_argument("-o", "--output", required=True)
    lanes.set_defaults(run=command_lanes)

    fit = commands.add_parser("fit", help="least-squares optimum bank and spurs")
    case_arguments(fit)
    fit.add_argument("--fix-b", action="store_true", help="hold B at zero")
    fit.add_argument("-o", "--output")
    fit.set_defaults(run=command_fit)

    spur = commands.add_parser("spur", help="measure the spurs of a lane or output file")
    spur.add_argument("file")
    spur.add_argument("--signal", required=True)
    spur.add_argument("--skip", type=int, default=0, help="words to drop at the start")
    spur.add_argument("--segment", type=int, default=0,
                      help="transform length in samples, 0 for the whole record")
    spur.add_argument("--window", default="rect", help="rect or a scipy window name")
    spur.set_defaults(run=command_spur)

    args = parser.parse_args(argv)
    args.run(args)


if __name__ == "__main__":
    sys.exit(main())
