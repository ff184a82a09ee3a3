#!/usr/bin/env python3
# ============================================================================
# frontend.py : zero-IF front end, optimum corrections and image figures
# ============================================================================
"""Analog front end of a zero-IF receiver and image figures of the I/Q corrector.

Signals
  A signal is a comma-separated list of components, each optionally followed
  by '@LEVEL' in dBFS, the complex power relative to a full-scale complex tone:
    noise:F1:F2   complex noise, flat from F1 to F2 of the sample rate (signed)
    tone:F        complex tone at F, snapped to the measurement grid
  Example: noise:0.05:0.35@-10  or  tone:0.03@-4,tone:-0.035@-17

Seeds are readable words hashed to integers (SHA-256, first 8 bytes).
"""

import argparse
import hashlib
import json
import sys
from dataclasses import asdict, dataclass

import numpy as np
import scipy.fft
import scipy.linalg
import scipy.signal

# ============================================================================
# Builds and ranges
# ============================================================================


@dataclass(frozen=True)
class Build:
    samples: int
    width: int
    taps: int
    coef_w: int

    @property
    def tap_frac(self):
        return self.coef_w + 1

    @property
    def offset_frac(self):
        return self.coef_w - self.width + 4

    @property
    def full_scale(self):
        return 2 ** (self.width - 1)

    @property
    def lead(self):
        return (self.taps - 1 + self.samples - 1) // self.samples

    @property
    def fields(self):
        return 2 * self.taps + 2


BUILDS = {"default": Build(4, 12, 8, 18),
          "s1w16t4c20": Build(1, 16, 4, 20),
          "s2w14t12c20": Build(2, 14, 12, 20),
          "s8w10t4c16": Build(8, 10, 4, 16),
          "s1w8t2c12": Build(1, 8, 2, 12)}

GAIN_RANGE = 0.02
PHASE_RANGE_DEG = 3.0
BANDWIDTH_RANGE = 0.03
SKEW_RANGE = 0.01
OFFSET_RANGE = 0.01

# Branch filters: Butterworth, 3-dB bandwidth in units of the sample rate
FILTER_ORDER = 3
FILTER_CORNER = 0.45

# measurement segments, and the grid on which tones are placed
SEGMENT = 4096
DC_GUARD = 4


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


# ============================================================================
# Front end
# ============================================================================


@dataclass
class FrontEnd:
    """Branch errors, each split evenly between I and Q: gain, filter
    bandwidth and sampling delay (in samples) of the I branch less those of
    the Q branch, and the angle between the LO phases less 90 degrees.
    Offsets are in LSB."""
    gain: float
    phase_deg: float
    bandwidth: float
    skew: float
    offset_i: float
    offset_q: float
    order: int = FILTER_ORDER
    corner: float = FILTER_CORNER

    @classmethod
    def draw(cls, name, build, scale=1.0, **options):
        rng = np.random.default_rng(seed_of(name))
        full_scale = build.full_scale
        return cls(gain=rng.uniform(-GAIN_RANGE, GAIN_RANGE) * scale,
                   phase_deg=rng.uniform(-PHASE_RANGE_DEG, PHASE_RANGE_DEG) * scale,
                   bandwidth=rng.uniform(-BANDWIDTH_RANGE, BANDWIDTH_RANGE) * scale,
                   skew=rng.uniform(-SKEW_RANGE, SKEW_RANGE) * scale,
                   offset_i=rng.uniform(-OFFSET_RANGE, OFFSET_RANGE) * full_scale * scale,
                   offset_q=rng.uniform(-OFFSET_RANGE, OFFSET_RANGE) * full_scale * scale,
                   **options)

    @classmethod
    def corner_case(cls, build, signs=(1, 1, 1, 1, 1, -1), **options):
        """Every error at the edge of its range."""
        full_scale = build.full_scale
        return cls(gain=GAIN_RANGE * signs[0], phase_deg=PHASE_RANGE_DEG * signs[1],
                   bandwidth=BANDWIDTH_RANGE * signs[2], skew=SKEW_RANGE * signs[3],
                   offset_i=OFFSET_RANGE * full_scale * signs[4],
                   offset_q=OFFSET_RANGE * full_scale * signs[5], **options)

    def _filter(self, freq, detune):
        b, a = scipy.signal.butter(self.order, 2 * np.pi * self.corner * (1.0 + detune),
                                   analog=True)
        _, response = scipy.signal.freqs(b, a, 2 * np.pi * np.asarray(freq, float))
        return response

    def branches(self, freq):
        """Responses of the I and Q branches, gain, filter and sampling instant."""
        freq = np.asarray(freq, float)
        half = lambda value: value / 2.0
        branch_i = (1.0 + half(self.gain)) * self._filter(freq, half(self.bandwidth)) \
            * np.exp(-1j * np.pi * freq * self.skew)
        branch_q = (1.0 - half(self.gain)) * self._filter(freq, -half(self.bandwidth)) \
            * np.exp(1j * np.pi * freq * self.skew)
        return branch_i, branch_q

    def responses(self, freq):
        """G1 and G2 of y = g1 * x + g2 * conj(x) at the given frequencies."""
        branch_i, branch_q = self.branches(freq)
        theta = np.radians(self.phase_deg) / 2.0
        g1 = (branch_i * np.exp(-1j * theta) + branch_q * np.exp(1j * theta)) / 2.0
        g2 = (branch_i * np.exp(1j * theta) - branch_q * np.exp(-1j * theta)) / 2.0
        return g1, g2

    def table(self):
        return asdict(self)


# ============================================================================
# Signals
# ============================================================================


@dataclass
class Component:
    kind: str
    low: float
    high: float
    level: float


class Signal:
    def __init__(self, components):
        self.components = components

    @classmethod
    def parse(cls, text, default_level=-10.0):
        components = []
        for item in text.split(","):
            spec, _, level = item.partition("@")
            parts = spec.split(":")
            level = float(level) if level else default_level
            if parts[0] == "noise" and len(parts) == 3:
                low, high = sorted((float(parts[1]), float(parts[2])))
                components.append(Component("noise", low, high, level))
            elif parts[0] == "tone" and len(parts) == 2:
                freq = round(float(parts[1]) * SEGMENT) / SEGMENT
                components.append(Component("tone", freq, freq, level))
            else:
                raise ValueError(f"bad signal component '{item}'")
        return cls(components)

    def is_tone(self):
        return all(c.kind == "tone" for c in self.components)

    def occupied(self, length, margin=1, dc_guard=DC_GUARD):
        """Signed bins of a length-point grid that carry the signal. Noise bins
        next to DC are left out, because the residual mean leaks into them
        through the measurement window."""
        bins = []
        for comp in self.components:
            if comp.kind == "tone":
                bins.append(np.array([int(round(comp.low * length))]))
            else:
                first = int(np.ceil(comp.low * length - 1e-9)) + margin
                last = int(np.floor(comp.high * length + 1e-9)) - margin
                bins.append(np.arange(first, last + 1))
        bins = np.unique(np.concatenate(bins))
        guard = 0 if self.is_tone() else dc_guard * length // SEGMENT
        return bins[(np.abs(bins) > guard) & (np.abs(bins) < length // 2)]

    def symmetric(self):
        """True when the spectrum is its own mirror image about DC."""
        power = {}
        for comp in self.components:
            key = (comp.kind, round(comp.low, 9), round(comp.high, 9))
            power[key] = power.get(key, 0.0) + 10 ** (comp.level / 10)
        for (kind, low, high), value in power.items():
            mirror = power.get((kind, round(-high, 9), round(-low, 9)))
            if mirror is None or abs(mirror - value) > 1e-9 * value:
                return False
        return True


def level_power(level, build):
    return float(build.full_scale) ** 2 * 10.0 ** (level / 10.0)


# ============================================================================
# Records
# ============================================================================


@dataclass
class Record:
    """Ideal signal x, its image-free reference g1 * x, and the quantized
    branch samples with their overrange flags."""
    x: np.ndarray
    reference: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    over: np.ndarray
    spectrum: np.ndarray

    @property
    def length(self):
        return len(self.x)

    def y(self):
        return self.y_i.astype(float) + 1j * self.y_q.astype(float)


def spectrum_of(signal, build, length, seed_name):
    """Bin amplitudes of the ideal signal on the length-point grid."""
    rng = np.random.default_rng(seed_of(seed_name))
    spectrum = np.zeros(length, complex)
    for comp in signal.components:
        power = level_power(comp.level, build)
        if comp.kind == "tone":
            index = int(round(comp.low * length)) % length
            spectrum[index] += np.sqrt(power) * np.exp(2j * np.pi * rng.uniform())
        else:
            first = int(np.ceil(comp.low * length - 1e-9))
            last = int(np.floor(comp.high * length + 1e-9))
            bins = np.arange(first, last + 1)
            bins = bins[np.abs(bins) < length // 2]
            coef = rng.standard_normal(len(bins)) + 1j * rng.standard_normal(len(bins))
            coef *= np.sqrt(power / np.sum(np.abs(coef) ** 2))
            spectrum[bins % length] += coef
    return spectrum


def make_record(front_end, signal, build, length, seed_name):
    if length % SEGMENT:
        raise ValueError(f"record length {length} is not a multiple of {SEGMENT}")
    spectrum = spectrum_of(signal, build, length, seed_name)
    freq = scipy.fft.fftfreq(length)
    g1, g2 = front_end.responses(freq)
    mirror = np.conj(spectrum[(-np.arange(length)) % length])
    x = scipy.fft.ifft(spectrum, workers=4) * length
    reference = scipy.fft.ifft(g1 * spectrum, workers=4) * length
    y = scipy.fft.ifft(g1 * spectrum + g2 * mirror, workers=4) * length
    del mirror
    top = build.full_scale
    analog_i = np.floor(y.real + front_end.offset_i + 0.5)
    analog_q = np.floor(y.imag + front_end.offset_q + 0.5)
    del y
    over = (analog_i > top - 1) | (analog_i < -top) | (analog_q > top - 1) | (analog_q < -top)
    y_i = np.clip(analog_i, -top, top - 1).astype(np.int32)
    y_q = np.clip(analog_q, -top, top - 1).astype(np.int32)
    return Record(x, reference, y_i, y_q, over, spectrum)


def join_records(first, second):
    return Record(*(np.concatenate([a, b]) for a, b in
                    zip((first.x, first.reference, first.y_i, first.y_q, first.over),
                        (second.x, second.reference, second.y_i, second.y_q, second.over))),
                  second.spectrum)


# ============================================================================
# Banks
# ============================================================================


@dataclass
class Bank:
    """Correction in real units: complex taps w and complex offset d in LSB."""
    taps: np.ndarray
    offset: complex = 0.0

    @classmethod
    def zero(cls, build):
        return cls(np.zeros(build.taps, complex), 0.0)

    @classmethod
    def from_fields(cls, fields, build):
        fields = np.asarray(fields, dtype=np.int64)
        tap_unit = 2.0 ** build.tap_frac
        offset_unit = 2.0 ** build.offset_frac
        taps = (fields[2::2] + 1j * fields[3::2]) / tap_unit
        return cls(taps, complex(fields[0], fields[1]) / offset_unit)

    def fields(self, build):
        """Nearest register fields, saturated to C bits."""
        top = 2 ** (build.coef_w - 1)
        limit = lambda value: int(min(max(round(value), -top), top - 1))
        out = [limit(self.offset.real * 2 ** build.offset_frac),
               limit(self.offset.imag * 2 ** build.offset_frac)]
        for tap in self.taps:
            out += [limit(tap.real * 2 ** build.tap_frac), limit(tap.imag * 2 ** build.tap_frac)]
        return out

    def constant(self):
        return self.offset + np.conj(self.offset) * np.sum(self.taps)

    def tap_response(self, freq):
        lags = np.arange(len(self.taps))
        return np.exp(-2j * np.pi * np.outer(np.asarray(freq, float), lags)) @ self.taps


def correct_float(y, bank):
    """z = v + sum over m of w[m] conj(v[n-m]), v = y - d, zero history."""
    v = y - bank.offset
    z = v.copy()
    for lag, tap in enumerate(bank.taps):
        z[lag:] += tap * np.conj(v[:len(v) - lag])
    return z


def correct_fixed(y_i, y_q, fields, build):
    """Output of the filter of the design specification, section 3.1, for one
    bank over a run of samples whose history starts at zero."""
    fields = np.asarray(fields, dtype=np.int64)
    shift = build.tap_frac
    d_i, d_q = int(fields[0]), int(fields[1])
    real, imag = fields[2::2], fields[3::2]
    sum_r, sum_i = int(real.sum()), int(imag.sum())
    p_i = d_i * sum_r + d_q * sum_i
    p_q = d_i * sum_i - d_q * sum_r
    e_i = (d_i << (build.width - 3)) + (p_i >> build.offset_frac)
    e_q = (d_q << (build.width - 3)) + (p_q >> build.offset_frac)

    y_i = np.asarray(y_i, dtype=np.int64)
    y_q = np.asarray(y_q, dtype=np.int64)
    acc_i = (y_i << shift) - e_i
    acc_q = (y_q << shift) - e_q
    for lag in range(build.taps):
        past_i = np.concatenate([np.zeros(lag, np.int64), y_i[:len(y_i) - lag]])
        past_q = np.concatenate([np.zeros(lag, np.int64), y_q[:len(y_q) - lag]])
        acc_i += real[lag] * past_i + imag[lag] * past_q
        acc_q += imag[lag] * past_i - real[lag] * past_q

    def round_saturate(acc):
        floor = acc >> shift
        rest = acc - (floor << shift)
        half = 1 << (shift - 1)
        up = (rest > half) | ((rest == half) & (floor & 1 == 1))
        value = floor + up
        top = build.full_scale
        saturated = (value > top - 1) | (value < -top)
        return np.clip(value, -top, top - 1), saturated

    z_i, sat_i = round_saturate(acc_i)
    z_q, sat_q = round_saturate(acc_q)
    return z_i, z_q, sat_i | sat_q


# ============================================================================
# Image figures
# ============================================================================


class ImageMeter:
    """Image power at -f over the signal at f, from the front end's
    responses and a bank's taps, over the occupied band of a signal."""

    def __init__(self, front_end, signal, length=SEGMENT, freq=None):
        self.freq = signal.occupied(length) / length if freq is None else np.asarray(freq, float)
        self.g1, _ = front_end.responses(self.freq)
        _, self.g2_mirror = front_end.responses(-self.freq)

    def ratio(self, bank):
        direct = self.g1 + bank.tap_response(self.freq) * np.conj(self.g2_mirror)
        image = self.g2_mirror + bank.tap_response(-self.freq) * np.conj(self.g1)
        return np.abs(image) ** 2 / np.abs(direct) ** 2

    def irr(self, bank):
        return summarize_ratio(self.ratio(bank))


def image_ratio(front_end, bank, freq):
    return ImageMeter(front_end, None, freq=freq).ratio(bank)


def summarize_ratio(ratio):
    ratio = np.maximum(np.asarray(ratio, float), 1e-30)
    return {"irr_db": float(-10 * np.log10(np.mean(ratio))),
            "worst_db": float(-10 * np.log10(np.max(ratio)))}


def bank_irr(front_end, bank, signal, length=SEGMENT):
    """Image rejection of a bank over the occupied band, from the responses."""
    return ImageMeter(front_end, signal, length).irr(bank)


def measure_irr(z, x, signal, segment=SEGMENT):
    """Image rejection by FFT across the occupied band. Each output bin is
    fitted over the segments to the reference at the same bin and to the
    mirror of the reference, which separates the image at -f from the signal
    that an input symmetric about DC also has there."""
    count = len(z) // segment
    if count < 4:
        raise ValueError("too few segments to measure the image")
    window = np.ones(segment) if signal.is_tone() else scipy.signal.get_window("blackmanharris", segment)
    shape = (count, segment)
    z_bins = scipy.fft.fft(z[-count * segment:].reshape(shape) * window, axis=1, workers=4)
    x_bins = scipy.fft.fft(x[-count * segment:].reshape(shape) * window, axis=1, workers=4)
    occupied = signal.occupied(segment)

    def fit(target, first, second):
        columns = [first, second]
        energy = [np.sum(np.abs(c) ** 2) for c in columns]
        keep = [k for k in range(2) if energy[k] > 1e-9 * max(energy)]
        matrix = np.stack([columns[k] for k in keep], axis=1)
        solution = np.linalg.lstsq(matrix, target, rcond=None)[0]
        out = np.zeros(2, complex)
        out[keep] = solution
        return out

    ratio = np.empty(len(occupied))
    for index, k in enumerate(occupied):
        up, down = k % segment, (-k) % segment
        direct = fit(z_bins[:, up], x_bins[:, up], np.conj(x_bins[:, down]))[0]
        image = fit(z_bins[:, down], x_bins[:, down], np.conj(x_bins[:, up]))[1]
        ratio[index] = abs(image) ** 2 / max(abs(direct) ** 2, 1e-300)
    result = summarize_ratio(ratio)
    result["bins"] = int(len(occupied))
    return result


def residual_mean(z):
    return {"i": float(np.mean(z.real)), "q": float(np.mean(z.imag))}


# ============================================================================
# Least-squares optimum
# ============================================================================


def least_squares(record, build, start=0, count=None, target="common"):
    """Widely linear correction of TAPS causal taps and an offset constant
    that brings z = y + sum w conj(y[n-m]) - e closest to a scaled reference.
    The reference is the ideal signal through the common response g1
    ("common") or the ideal signal itself ("ideal")."""
    stop = record.length if count is None else start + count
    y = record.y()[:stop]
    goal = (record.reference if target == "common" else record.x)[:stop]
    taps = build.taps
    unknowns = taps + 2
    normal = np.zeros((unknowns, unknowns), complex)
    right = np.zeros(unknowns, complex)
    chunk = 1 << 18
    first = max(start, taps - 1)
    for begin in range(first, stop, chunk):
        end = min(stop, begin + chunk)
        columns = [np.conj(y[begin - lag:end - lag]) for lag in range(taps)]
        columns += [-np.ones(end - begin), -goal[begin:end]]
        matrix = np.stack(columns, axis=1)
        normal += matrix.conj().T @ matrix
        right += matrix.conj().T @ (-y[begin:end])
    solution = scipy.linalg.solve(normal, right, assume_a="her")
    w = solution[:taps]
    constant = solution[taps]
    total = np.sum(w)
    offset = (constant - np.conj(constant) * total) / (1.0 - abs(total) ** 2)
    return Bank(w, offset), complex(solution[taps + 1])


# ============================================================================
# Blind fixed point
# ============================================================================


def record_correlations(y, lags):
    """r(j) = E[v[n] conj(v[n-j])] and c(j) = E[v[n] v[n-j]] of the
    mean-removed input for j = 0 .. lags-1, measured on a record."""
    v = y - np.mean(y)
    r = np.empty(lags, complex)
    c = np.empty(lags, complex)
    for lag in range(lags):
        head, tail = v[lag:], v[:len(v) - lag]
        r[lag] = np.mean(head * np.conj(tail))
        c[lag] = np.mean(head * tail)
    return r, c


def expected_correlations(front_end, signal, build, lags, grid=1 << 14):
    """The same correlations over the ensemble of the signal's draws, with
    the quantization noise of both branches added."""
    power = np.zeros(grid)
    for comp in signal.components:
        total = level_power(comp.level, build)
        if comp.kind == "tone":
            power[int(round(comp.low * grid)) % grid] += total
        else:
            bins = np.arange(int(np.ceil(comp.low * grid)), int(np.floor(comp.high * grid)) + 1)
            power[bins % grid] += total / len(bins)
    freq = scipy.fft.fftfreq(grid)
    mirror = (-np.arange(grid)) % grid
    g1, g2 = front_end.responses(freq)
    density = np.abs(g1) ** 2 * power + np.abs(g2) ** 2 * power[mirror]
    pseudo = g1 * g2[mirror] * power + g2 * g1[mirror] * power[mirror]
    r = scipy.fft.ifft(density) * grid
    c = scipy.fft.ifft(pseudo) * grid
    r[0] += 2.0 / 12.0
    return r[:lags], c[:lags]


class PseudoModel:
    """Output pseudo-correlations c(0..T-1) as a function of the taps,

    c(k) = C(k) + sum_m w_m (R(m-k) + R(m+k)) + sum_m,l w_m w_l conj(C(k+l-m))

    with R and C the input correlations (R(-j) = conj R(j), C(-j) = C(j))."""

    def __init__(self, r, c, taps):
        self.taps = taps
        self.r = np.asarray(r, complex)
        self.c = np.asarray(c, complex)
        self.power = float(self.r[0].real)
        lags = np.arange(taps)
        k, m, l = np.meshgrid(lags, lags, lags, indexing="ij")
        self.quad = np.conj(self.c[np.abs(k + l - m)])
        self.linear = self.r_at(m[:, :, 0] - k[:, :, 0]) + self.r_at(m[:, :, 0] + k[:, :, 0])
        self.constant = self.c[:taps].copy()

    def r_at(self, lag):
        lag = np.asarray(lag)
        return np.where(lag >= 0, self.r[np.abs(lag)], np.conj(self.r[np.abs(lag)]))

    def jacobian0(self):
        return self.linear

    def value(self, w):
        return self.constant + self.linear @ w + np.einsum("kml,m,l->k", self.quad, w, w)

    def jacobian(self, w):
        return self.linear + np.einsum("kml,l->km", self.quad, w) + np.einsum("klm,l->km", self.quad, w)

    def row_bound(self):
        """h of the design specification, section 6.2, per sample."""
        lags = self.r[:self.taps]
        return 2.0 * float(np.sum(np.abs(lags.real) + np.abs(lags.imag)))


def blind_fixed_point(front_end, signal, build, start_taps=None, rcond=1e-12, iterations=100,
                      record=None):
    """Taps at which c(0..T-1) of the output vanish, by Newton steps from the
    starting taps, on the ensemble statistics (or on a record's). Steps are
    of least norm, so a direction that the input does not observe at all
    keeps its starting value. The singular values of the Jacobian, relative
    to the power, tell how well each direction is observed."""
    if record is None:
        r, c = expected_correlations(front_end, signal, build, 2 * build.taps)
    else:
        r, c = record_correlations(record.y(), 2 * build.taps)
    model = PseudoModel(r, c, build.taps)
    w = np.zeros(build.taps, complex) if start_taps is None else np.array(start_taps, complex)
    for _ in range(iterations):
        value = model.value(w)
        if np.linalg.norm(value) < 1e-14 * model.power:
            break
        w = w - np.linalg.lstsq(model.jacobian(w), value, rcond=rcond)[0]
    residual = float(np.linalg.norm(model.value(w)) / model.power)
    singular = np.linalg.svd(model.jacobian0(), compute_uv=False) / model.power
    offset = complex(front_end.offset_i, front_end.offset_q)
    return Bank(w, offset), {"residual": residual, "jacobian_sv": singular.tolist()}


def input_model(front_end, signal, build):
    r, c = expected_correlations(front_end, signal, build, 2 * build.taps)
    return PseudoModel(r, c, build.taps)


def loop_step(model, window, shift):
    """Magnitude-mode step per sample of the window: the raw lag sums of a
    window of N samples are moved by 2^-(L(h) + 1 + q)."""
    return window * 2.0 ** -(int(np.floor(np.log2(window * model.row_bound()))) + 1 + shift)


def mean_field(front_end, signal, build, updates, window, shift=0, start_taps=None):
    """Image rejection after each update of the plain magnitude-mode loop
    on the ensemble statistics, with no estimate noise, rounding or leakage."""
    model = input_model(front_end, signal, build)
    step = loop_step(model, window, shift)
    meter = ImageMeter(front_end, signal)
    w = np.zeros(build.taps, complex) if start_taps is None else np.array(start_taps, complex)
    irr = []
    for _ in range(updates):
        w = w - step * model.value(w)
        irr.append(meter.irr(Bank(w))["irr_db"])
    return np.array(irr), w


def loop_stability(front_end, signal, build, blind):
    """Eigenvalues of the update's Jacobian at the blind fixed point,
    relative to the power. The plain loop leaves the fixed point along any
    eigenvalue whose real part is negative."""
    model = input_model(front_end, signal, build)
    values = np.linalg.eigvals(model.jacobian(blind.taps)) / model.power
    return sorted(values, key=lambda v: v.real)


def tap_error_power(bank, other):
    return float(np.sum(np.abs(np.asarray(bank.taps) - np.asarray(other.taps)) ** 2))


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="front-end model and optimum corrections")
    parser.add_argument("--build", default="default", choices=sorted(BUILDS))
    parser.add_argument("--signal", default="noise:0.05:0.35@-10")
    parser.add_argument("--front-end", default="osprey", help="seed name, or 'corner'")
    parser.add_argument("--signal-seed", default="heron")
    parser.add_argument("--samples", type=int, default=1 << 20)
    parser.add_argument("--order", type=int, default=FILTER_ORDER)
    parser.add_argument("--corner", type=float, default=FILTER_CORNER)
    parser.add_argument("--updates", type=int, default=256, help="updates of the noise-free loop")
    parser.add_argument("--window-log2", type=int, default=12, help="beats of the loop's window")
    parser.add_argument("--json", help="write the figures here")
    args = parser.parse_args()

    build = BUILDS[args.build]
    options = {"order": args.order, "corner": args.corner}
    front_end = FrontEnd.corner_case(build, **options) if args.front_end == "corner" \
        else FrontEnd.draw(args.front_end, build, **options)
    signal = Signal.parse(args.signal)
    record = make_record(front_end, signal, build, args.samples, args.signal_seed)

    reset = Bank.zero(build)
    ls_bank, scale = least_squares(record, build)
    ls_ideal, _ = least_squares(record, build, target="ideal")
    blind, blind_info = blind_fixed_point(front_end, signal, build)
    ls_fixed = Bank.from_fields(ls_bank.fields(build), build)
    z_i, z_q, _ = correct_fixed(record.y_i, record.y_q, ls_bank.fields(build), build)
    z = z_i + 1j * z_q
    loop, _ = mean_field(front_end, signal, build, args.updates, build.samples << args.window_log2)
    stability = loop_stability(front_end, signal, build, blind)

    figures = {
        "front_end": front_end.table(),
        "signal": args.signal,
        "symmetric": signal.symmetric(),
        "overrange": int(record.over.sum()),
        "reset": bank_irr(front_end, reset, signal),
        "least_squares": bank_irr(front_end, ls_bank, signal),
        "least_squares_fields": bank_irr(front_end, ls_fixed, signal),
        "least_squares_plain_ideal": bank_irr(front_end, ls_ideal, signal),
        "least_squares_scale": [scale.real, scale.imag],
        "blind": bank_irr(front_end, blind, signal),
        "blind_residual": blind_info["residual"],
        "jacobian_sv": blind_info["jacobian_sv"],
        "loop_best": [float(loop.max()), int(loop.argmax()) + 1],
        "loop_end": float(loop[-1]),
        "least_stable": [float(stability[0].real), float(stability[0].imag)],
        "measured_reset": measure_irr(record.y() - np.mean(record.y()), record.x, signal),
        "measured_least_squares": measure_irr(z, record.x, signal),
        "mean_least_squares": residual_mean(z - record.reference),
        "least_squares_taps": [[float(t.real), float(t.imag)] for t in ls_bank.taps],
        "blind_taps": [[float(t.real), float(t.imag)] for t in blind.taps],
    }
    for key, value in figures.items():
        print(f"{key:<24} {value}")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(figures, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
