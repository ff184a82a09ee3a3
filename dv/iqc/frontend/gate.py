#!/usr/bin/env python3
# ============================================================================
# gate.py : closed-loop image targets on the I/Q corrector model
# ============================================================================

import argparse
import concurrent.futures
import ctypes
import hashlib
import json
import os
import subprocess
import sys
import time

import numpy as np
import scipy.linalg

import frontend as fe

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
MODEL_SOURCE = os.path.join(ROOT, "dv", "iqc", "model", "chg_iqc_model.c")

# ============================================================================
# Registers
# ============================================================================

ADDR_CONFIG = 0x004
ADDR_CTRL = 0x00C
ADDR_QUAL = 0x028
ADDR_CLIP_LIMIT = 0x02C
ADDR_GEAR = {"acq": 0x040, "trk": 0x060}

CTRL_ENABLE = 0x1
CTRL_MAGNITUDE = 0x2
STATUS_GEAR = 0x8
VERDICT_REASONS = 0xF
VERDICT_REVERT = 0x800

STEP_WORDS = ("offset_sign", "tap_sign", "offset_mag", "tap_mag")
SIGN_BASE_COEF_W = 18


def reset_settings(build):
    """Reset values of the design specification, section 8."""
    limit = lambda value: min(max(value, 0), build.coef_w - 2)
    sign = lambda bounds: tuple(limit(v + build.coef_w - SIGN_BASE_COEF_W) for v in bounds)
    settings = {
        "acq": {"block_log2": 12, "up_run": 3, "leak_shift": 8,
                "offset_sign": sign((0, 10, 8)), "tap_sign": sign((2, 12, 10)),
                "offset_mag": (0, 3, 0), "tap_mag": (0, 3, 0),
                "good_bound": 0x4000, "bad_bound": 0x10000},
        "trk": {"block_log2": 16, "up_run": 3, "leak_shift": 8,
                "offset_sign": sign((0, 3, 2)), "tap_sign": sign((2, 5, 4)),
                "offset_mag": (2, 4, 3), "tap_mag": (2, 4, 3),
                "good_bound": 0x1000, "bad_bound": 0x2000},
        "low_power": 2 * build.width - 17, "improper_shift": 2, "revert_count": 4,
        "acq_updates": 48, "clip_limit": 16,
    }
    for gear in ("acq", "trk"):
        for word in STEP_WORDS:
            settings[gear][word] = tuple(limit(v) for v in settings[gear][word])
    return settings


def apply_overrides(settings, overrides):
    """Overrides are 'gear.name=value' or 'name=value'; step bounds are
    'q_min,q_max,q_init'."""
    settings = json.loads(json.dumps(settings))
    for text in overrides:
        name, _, value = text.partition("=")
        parts = [int(v, 0) for v in value.split(",")]
        parsed = parts[0] if len(parts) == 1 else parts
        gear, _, key = name.partition(".")
        if key:
            if gear not in ("acq", "trk") or key not in settings[gear]:
                raise ValueError(f"unknown setting '{name}'")
            settings[gear][key] = parsed
        else:
            if name not in settings or name in ("acq", "trk"):
                raise ValueError(f"unknown setting '{name}'")
            settings[name] = parsed
    return settings


def setting_words(settings):
    """Register words of a settings set, in address order."""
    words = {}
    for gear, base in ADDR_GEAR.items():
        values = settings[gear]
        words[base] = values["block_log2"] | values["up_run"] << 8 | values["leak_shift"] << 16
        for index, word in enumerate(STEP_WORDS):
            q_min, q_max, q_init = values[word]
            words[base + 4 * (index + 1)] = q_min | q_max << 8 | q_init << 16
        words[base + 0x14] = values["good_bound"] & 0xFFFFFFFF
        words[base + 0x18] = values["bad_bound"] & 0xFFFFFFFF
    words[ADDR_QUAL] = (settings["low_power"] & 0x7F) | settings["improper_shift"] << 8 \
        | settings["revert_count"] << 12 | settings["acq_updates"] << 16
    words[ADDR_CLIP_LIMIT] = settings["clip_limit"]
    return words


def register_writes(settings, magnitude, current):
    """Writes that take the block from the register values it holds to the
    settings, then enable."""
    writes = [(addr, data) for addr, data in sorted(setting_words(settings).items())
              if current.get(addr) != data]
    writes.append((ADDR_CTRL, CTRL_ENABLE | (CTRL_MAGNITUDE if magnitude else 0)))
    return writes


# ============================================================================
# Model library
# ============================================================================

def build_library(build_dir, model):
    sources = [model, os.path.join(HERE, "gate_loop.c")]
    tag = hashlib.sha256(os.path.abspath(model).encode()).hexdigest()[:8]
    library = os.path.join(build_dir, f"libiqc_gate_{tag}.so")
    if not os.path.exists(library) or any(os.path.getmtime(s) > os.path.getmtime(library)
                                          for s in sources):
        # Link to a private name and rename, so that a run still holding the
        # old library keeps its copy.
        scratch = f"{library}.{os.getpid()}"
        subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-Wall", "-Wextra",
                        "-I" + os.path.dirname(model), "-I" + os.path.join(ROOT, "include"),
                        "-o", scratch] + sources + ["-lm"], check=True)
        os.replace(scratch, library)
    return library


class Model:
    def __init__(self, library, build):
        lib = ctypes.CDLL(library)
        lib.gate_new.restype = ctypes.c_void_p
        lib.gate_new.argtypes = [ctypes.c_int] * 4
        lib.gate_free.argtypes = [ctypes.c_void_p]
        lib.gate_write.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32]
        lib.gate_read.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.POINTER(ctypes.c_uint32)]
        pointer = np.ctypeslib.ndpointer
        lib.gate_run.restype = ctypes.c_long
        lib.gate_run.argtypes = [ctypes.c_void_p, ctypes.c_long,
                                 pointer(np.int32, flags="C"), pointer(np.uint32, flags="C"),
                                 pointer(np.uint8, flags="C"), pointer(np.int32, flags="C"),
                                 pointer(np.uint32, flags="C"), ctypes.POINTER(ctypes.c_long),
                                 pointer(np.int64, flags="C"), ctypes.c_long]
        self.lib = lib
        self.build = build
        self.row = lib.gate_event_row()
        self.head = lib.gate_event_head()
        self.handle = lib.gate_new(build.samples, build.width, build.taps, build.coef_w)
        if not self.handle:
            raise RuntimeError("the model refused the build")

    def close(self):
        if self.handle:
            self.lib.gate_free(self.handle)
            self.handle = None

    def write(self, addr, data):
        if self.lib.gate_write(self.handle, addr, data):
            raise RuntimeError(f"write of 0x{data:08x} to 0x{addr:03x} ended with an error")

    def read(self, addr):
        data = ctypes.c_uint32()
        if self.lib.gate_read(self.handle, addr, ctypes.byref(data)):
            raise RuntimeError(f"read of 0x{addr:03x} ended with an error")
        return data.value

    def run(self, y_i, y_q, over, chunk=1 << 18):
        """Streams every sample in valid beats, then idle beats until the
        pipeline is empty, and returns the output samples and event rows."""
        s_count = self.build.samples
        beats = len(y_i) // s_count
        idle = 16
        packed = np.zeros((beats + idle, 2 * s_count), np.int32)
        packed[:beats, 0::2] = y_i[:beats * s_count].reshape(beats, s_count)
        packed[:beats, 1::2] = y_q[:beats * s_count].reshape(beats, s_count)
        masks = np.zeros(beats + idle, np.uint32)
        masks[:beats] = (over[:beats * s_count].reshape(beats, s_count).astype(np.uint32)
                         << np.arange(s_count, dtype=np.uint32)).sum(axis=1)
        valid = np.zeros(beats + idle, np.uint8)
        valid[:beats] = 1
        outputs, users, events = [], [], []
        for start in range(0, beats + idle, chunk):
            part = slice(start, min(beats + idle, start + chunk))
            count = part.stop - part.start
            out = np.empty((count, 2 * s_count), np.int32)
            user = np.empty(count, np.uint32)
            produced = ctypes.c_long()
            limit = 64 + count // 64
            rows = np.zeros((limit, self.row), np.int64)
            used = self.lib.gate_run(self.handle, count, np.ascontiguousarray(packed[part]),
                                     np.ascontiguousarray(masks[part]),
                                     np.ascontiguousarray(valid[part]), out, user,
                                     ctypes.byref(produced), rows, limit)
            if used < 0:
                raise RuntimeError("event buffer too small")
            outputs.append(out[:produced.value])
            users.append(user[:produced.value])
            events.append(rows[:used])
        out = np.concatenate(outputs)
        z_i = out[:, 0::2].reshape(-1)
        z_q = out[:, 1::2].reshape(-1)
        return z_i, z_q, np.concatenate(users), np.concatenate(events)


# ============================================================================
# Cases
# ============================================================================

NOISE = -10.0
TONE = -3.0
SAMPLES = 1 << 23
SWITCH_SAMPLES = 1 << 22
MEASURE_SAMPLES = 1 << 20

IRR_TARGET_DB = 60.0
BLIND_MARGIN_DB = 1.5
SETTLE_DB = 1.0
SETTLE_SAMPLES = 1 << 20
MEAN_LIMIT_LSB = 1.0


def seeded_tone(name, sign):
    rng = np.random.default_rng(fe.seed_of(name))
    return sign * rng.uniform(0.02, 0.45)


def gate_cases():
    """Each case: name, signal, kind, and for a switch the signal before it.
    Kinds: asym (IRR target), sym (blind fixed point), switch (IRR held in
    tracking), report (figures only)."""
    cases = [{"name": "onesided", "signal": f"noise:0.05:0.35@{NOISE}", "kind": "asym"},
             {"name": "asymmetric", "signal": f"noise:-0.30:0.10@{NOISE}", "kind": "asym"}]
    for freq in (0.02, -0.02, 0.45, -0.45, seeded_tone("tone-up", 1), seeded_tone("tone-down", -1)):
        cases.append({"name": f"tone{freq:+.3f}", "signal": f"tone:{freq:.6f}@{TONE}", "kind": "asym"})
    cases.append({"name": "symmetric", "signal": f"noise:-0.4:0.4@{NOISE}", "kind": "sym"})
    cases.append({"name": "twotone", "signal": "tone:0.03@-4,tone:-0.035@-17", "kind": "report"})
    cases.append({"name": "switch", "signal": f"noise:-0.4:0.4@{NOISE}", "kind": "switch",
                  "first": "noise:-0.4:0@-17,noise:0:0.4@-11"})
    cases.append({"name": "switch-narrow", "signal": f"noise:-0.4:0.4@{NOISE}", "kind": "report",
                  "first": f"noise:-0.30:0.10@{NOISE}"})
    corner = []
    for case in cases:
        if case["name"] in ("onesided", "asymmetric", "symmetric", "switch"):
            corner.append(dict(case, name=case["name"] + "-corner", front_end="corner"))
    return cases + corner


def front_end_of(spec, build, args):
    name = spec.get("front_end", args.front_end)
    options = {"order": args.order, "corner": args.corner}
    if name == "corner":
        return fe.FrontEnd.corner_case(build, **options)
    return fe.FrontEnd.draw(name, build, **options)


def make_input(spec, build, front_end, args):
    """Record of the case, the signal of its last part and the sample where
    that part starts."""
    signal = fe.Signal.parse(spec["signal"])
    if "first" in spec:
        first = fe.make_record(front_end, fe.Signal.parse(spec["first"]), build,
                               args.switch_samples, args.signal_seed + "-first")
        second = fe.make_record(front_end, signal, build, args.switch_samples, args.signal_seed)
        return fe.join_records(first, second), signal, args.switch_samples
    return fe.make_record(front_end, signal, build, args.samples, args.signal_seed), signal, 0


# ============================================================================
# Figures
# ============================================================================

def segments_of(events, build, total):
    """Banks in force over the run: (first sample, fields), one per swap,
    the reset bank first. A swap counts from cycle t_b + 2, two valid beats
    after the block's first beat."""
    head = events[:, :8]
    fields = events[:, 8:8 + build.fields]
    segments = [(0, [0] * build.fields)]
    for row, bank in zip(head, fields):
        if row[0] & 2:
            segments.append((int(row[2] - 2) * build.samples, bank.tolist()))
    return [(start, bank) for start, bank in segments if start < total]


def blocks_of(events):
    rows = events[events[:, 0] & 1 == 1]
    return [{"sample_beats": int(r[2]), "verdict": int(r[3]), "metric": int(r[4]),
             "status": int(r[5])} for r in rows]


def exact_check(record, z_i, z_q, segments, build, count=2):
    """Output samples of the last segments against the filter of the
    specification with the bank in force."""
    checked = mismatched = 0
    ends = [start for start, _ in segments[1:]] + [len(z_i)]
    history = build.taps - 1
    for (start, bank), end in list(zip(segments, ends))[-count:]:
        begin = max(0, start - history)
        ref_i, ref_q, _ = fe.correct_fixed(record.y_i[begin:end], record.y_q[begin:end], bank, build)
        skip = start - begin
        same = (ref_i[skip:] == z_i[start:end]) & (ref_q[skip:] == z_q[start:end])
        checked += len(same)
        mismatched += int(np.sum(~same))
    return checked, mismatched


def settle_point(levels, starts, steady):
    """First sample after which every bank's image stays within SETTLE_DB
    above the steady level, None if the last bank is outside."""
    above = np.nonzero(np.asarray(levels) > steady + SETTLE_DB)[0]
    if not len(above):
        return 0
    if above[-1] + 1 >= len(levels):
        return None
    return int(starts[above[-1] + 1])


def noise_floor(front_end, signal, build, settings, blind, magnitude):
    """Tap error power of the tracking gear on noise symmetric about DC.
    One-shot estimate from N samples: (T - 1/2)/N on white noise. The
    tracking loop w' = w - mu (J (w - w0) + n) keeps K = A K A^H + mu^2 Q
    with A = I - mu J, so each direction holds g / (2 - g) of its one-shot
    error, g its loop gain."""
    trk = settings["trk"]
    window = (1 << trk["block_log2"]) * build.samples
    one_shot = (build.taps - 0.5) / window
    if not magnitude:
        return {"one_shot": one_shot, "window": window}
    grid = 4096
    r, c = fe.expected_correlations(front_end, signal, build, grid, grid=grid)
    model = fe.PseudoModel(r[:2 * build.taps], c[:2 * build.taps], build.taps)
    power = model.power
    h_raw = 2 * window * np.sum(np.abs(r[:build.taps].real) + np.abs(r[:build.taps].imag))
    taps = build.taps
    jac = model.jacobian(blind.taps) * window
    lags = np.arange(grid)
    r_all = lambda lag: r[lag % grid]
    cov = np.zeros((taps, taps), complex)
    for k in range(taps):
        for l in range(taps):
            cov[k, l] = window * np.sum(r_all(lags) * r_all(lags - k + l)
                                        + r_all(lags + l) * r_all(lags - k))

    # per shift of the tracking gear: white-noise figure (tap 0 sees 2P, the
    # others P) and the band's figure from its Jacobian and lag-sum covariance
    q_min, q_max, _ = trk["tap_mag"]
    shifts, white, band = [], [], []
    for shift in range(q_min, q_max + 1):
        mu = 2.0 ** -(int(np.floor(np.log2(h_raw))) + 1 + shift)
        gain0, gain1 = 2 * mu * power * window, mu * power * window
        white.append(float(gain0 / (2 - gain0) / (2 * window)
                           + (taps - 1) * gain1 / (2 - gain1) / window))
        steady = scipy.linalg.solve_discrete_lyapunov(np.eye(taps) - mu * jac, mu ** 2 * cov)
        band.append(float(np.trace(steady).real))
        shifts.append(shift)
    return {"one_shot": one_shot, "window": window, "shifts": shifts, "white": white, "band": band}


def run_case(spec, args, library):
    started = time.time()
    build = fe.BUILDS[args.build]
    settings = apply_overrides(reset_settings(build), args.set)
    magnitude = args.mode == "magnitude"
    front_end = front_end_of(spec, build, args)
    record, signal, switch_at = make_input(spec, build, front_end, args)
    total = record.length

    # optimum corrections
    stretch = slice(max(0, total - args.measure), total)
    ls_bank, _ = fe.least_squares(record, build, start=max(switch_at, total - args.fit))
    ls_fields = ls_bank.fields(build)
    blind, blind_info = fe.blind_fixed_point(front_end, signal, build)

    # closed loop
    model = Model(library, build)
    try:
        reset_words = {addr: model.read(addr) for addr in setting_words(settings)}
        for addr, data in register_writes(settings, magnitude, reset_words):
            model.write(addr, data)
        written = {addr: model.read(addr) for addr in setting_words(settings)}
        config = model.read(ADDR_CONFIG)
        z_i, z_q, _, events = model.run(record.y_i, record.y_q, record.over)
    finally:
        model.close()
    model_seconds = time.time() - started
    if len(z_i) != total:
        raise RuntimeError(f"{len(z_i)} output samples for {total} input samples")
    z = z_i.astype(float) + 1j * z_q.astype(float)
    segments = segments_of(events, build, total)
    blocks = blocks_of(events)
    checked, mismatched = exact_check(record, z_i, z_q, segments, build)

    # image of every bank, on the signal in force at its start
    first_signal = fe.Signal.parse(spec["first"]) if "first" in spec else signal
    meters = {False: fe.ImageMeter(front_end, first_signal), True: fe.ImageMeter(front_end, signal)}
    starts = np.array([start for start, _ in segments])
    banks = [fe.Bank.from_fields(fields, build) for _, fields in segments]
    levels = np.array([-meters[bool(start >= switch_at)].irr(bank)["irr_db"]
                       for start, bank in zip(starts, banks)])

    # Steady level from the banks in force over the last quarter of the run
    # from reset, weighted by the samples each filtered. A switched case
    # settles on its first part.
    ends = np.append(starts[1:], total)
    reset_end = switch_at if switch_at else total
    from_reset = starts < reset_end
    weight = np.clip(np.minimum(ends, reset_end) - np.maximum(starts, reset_end - reset_end // 4),
                     0, None)
    steady = float(10 * np.log10(np.sum(weight * 10 ** (levels / 10)) / np.sum(weight)))
    settle = settle_point(levels[from_reset], starts[from_reset], steady)

    # measured image, and the mean left beside the signal's own
    measured = fe.measure_irr(z[stretch], record.x[stretch], signal)
    mean = fe.residual_mean(z[stretch] - record.reference[stretch])
    offset_error = banks[-1].offset - complex(front_end.offset_i, front_end.offset_q)
    ls_i, ls_q, _ = fe.correct_fixed(record.y_i, record.y_q, ls_fields, build)
    ls_z = (ls_i + 1j * ls_q)[stretch]
    result = {
        "name": spec["name"], "kind": spec["kind"], "signal": spec["signal"],
        "first": spec.get("first"), "front_end": front_end.table(),
        "settings": settings, "mode": args.mode, "config": config, "samples": total,
        "overrange": int(record.over.sum()),
        "irr": measured,
        "irr_bank": fe.bank_irr(front_end, banks[-1], signal),
        "irr_reset": fe.bank_irr(front_end, fe.Bank.zero(build), signal),
        "irr_ls": fe.bank_irr(front_end, fe.Bank.from_fields(ls_fields, build), signal),
        "irr_ls_measured": fe.measure_irr(ls_z, record.x[stretch], signal),
        "irr_blind": fe.bank_irr(front_end, blind, signal),
        "blind_residual": blind_info["residual"], "jacobian_sv": blind_info["jacobian_sv"],
        "mean": mean, "offset_error": [offset_error.real, offset_error.imag],
        "reset_words_differ": [f"0x{a:03x}" for a, v in reset_words.items()
                               if v != setting_words(reset_settings(build))[a]],
        "written_words_differ": [f"0x{a:03x}" for a, v in written.items()
                                 if v != setting_words(settings)[a]],
        "steady_db": steady, "settle": settle,
        "levels": [[int(s), round(float(v), 2)] for s, v in zip(starts, levels)],
        "blocks": len(blocks),
        "frozen": sum(1 for b in blocks if b["verdict"] & VERDICT_REASONS),
        "reverts": sum(1 for b in blocks if b["verdict"] & VERDICT_REVERT),
        "tracking_from": next((b["sample_beats"] * build.samples for b in blocks
                               if b["status"] & STATUS_GEAR), None),
        "exact": [checked, mismatched],
        "final_fields": segments[-1][1], "ls_fields": ls_fields,
        "blind_fields": blind.fields(build),
    }

    # noise-free loop on the ensemble statistics, at the smallest shift of
    # each gear, for as many updates as the run made
    acq_blocks = sum(1 for b in blocks if not b["status"] & STATUS_GEAR)
    trk_blocks = len(blocks) - acq_blocks
    stability = fe.loop_stability(front_end, signal, build, blind)
    result["least_stable"] = [float(stability[0].real), float(stability[0].imag)]
    if magnitude and not switch_at:
        acq, trk = settings["acq"], settings["trk"]
        window = lambda gear: (1 << gear["block_log2"]) * build.samples
        first, taps = fe.mean_field(front_end, signal, build, acq_blocks, window(acq),
                                    acq["tap_mag"][0])
        later, _ = fe.mean_field(front_end, signal, build, trk_blocks, window(trk),
                                 trk["tap_mag"][0], start_taps=taps)
        track = np.concatenate([first, later])
        result["mean_field"] = {"best": float(track.max()), "end": float(track[-1])}

    # symmetric input: noise floor of the tracking gear
    if spec["kind"] == "sym":
        floor = noise_floor(front_end, signal, build, settings, blind, magnitude)
        late = [bank for start, bank in zip(starts, banks) if start >= total // 2]
        taps = np.array([bank.taps for bank in late])
        floor["measured_spread"] = float(np.sum(np.var(taps, axis=0)))
        floor["measured_bias"] = float(np.sum(np.abs(taps.mean(axis=0) - blind.taps) ** 2))
        floor["blind_image"] = float(10 ** (-result["irr_blind"]["irr_db"] / 10))
        result["floor"] = floor

    # switch: every bank after the switch, and the output by windows
    if switch_at:
        after = [(start, level) for start, level in zip(starts, levels) if start >= switch_at]
        before = [level for start, level in zip(starts, levels) if start < switch_at]
        result["switch_at"] = switch_at
        result["held_worst_bank_irr"] = float(-max([before[-1]] + [l for _, l in after]))
        windows = []
        for begin in range(switch_at, total, MEASURE_SAMPLES):
            part = slice(begin, min(total, begin + MEASURE_SAMPLES))
            windows.append(fe.measure_irr(z[part], record.x[part], signal)["irr_db"])
        result["held_windows_irr"] = windows
        gears = [b["status"] & STATUS_GEAR for b in blocks
                 if b["sample_beats"] * build.samples >= switch_at]
        result["held_tracking"] = bool(gears) and all(gears)
    result["seconds"] = round(time.time() - started, 1)
    result["model_seconds"] = round(model_seconds, 1)
    result["failed"] = verdicts(result, args)
    return result


# ============================================================================
# Verdicts and report
# ============================================================================

def verdicts(result, args):
    failed = []
    checked, mismatched = result["exact"]
    if mismatched or not checked:
        failed.append(f"{mismatched} of {checked} output samples differ from the bank's filter")
    if result["reset_words_differ"]:
        failed.append("model reset values differ at " + " ".join(result["reset_words_differ"]))
    if result["written_words_differ"]:
        failed.append("settings read back differ at " + " ".join(result["written_words_differ"]))
    kind = result["kind"]
    if kind == "report":
        return failed
    for branch in ("i", "q"):
        if abs(result["mean"][branch]) >= MEAN_LIMIT_LSB:
            failed.append(f"residual mean {branch.upper()} {result['mean'][branch]:+.2f} LSB")
    if result["settle"] is None or result["settle"] > SETTLE_SAMPLES:
        failed.append("not within 1 dB of its steady image in 2^20 samples")
    if kind == "asym" and result["irr"]["irr_db"] < IRR_TARGET_DB:
        failed.append(f"IRR {result['irr']['irr_db']:.1f} dB")
    if kind == "sym":
        excess = result["irr_blind"]["irr_db"] - result["irr"]["irr_db"]
        if abs(excess) > BLIND_MARGIN_DB:
            failed.append(f"image {excess:+.1f} dB from the blind fixed point")
    if kind == "switch":
        if result["held_worst_bank_irr"] < IRR_TARGET_DB:
            failed.append(f"bank IRR fell to {result['held_worst_bank_irr']:.1f} dB after the switch")
        if min(result["held_windows_irr"]) < IRR_TARGET_DB:
            failed.append(f"output IRR fell to {min(result['held_windows_irr']):.1f} dB after the switch")
        if not result["held_tracking"]:
            failed.append("left the tracking gear after the switch")
    return failed


def samples_text(value):
    if value is None:
        return "never"
    return f"{value / 2 ** 20:.2f}M"


def print_table(results):
    print(f"{'case':<22} {'kind':<7} {'IRR':>6} {'worst':>6} {'bank':>6} {'LS':>6} {'blind':>6} "
          f"{'reset':>6} {'loop':>6} {'min Re':>8} {'mean I':>7} {'mean Q':>7} {'settle':>7} "
          f"{'blk':>4} {'frz':>4} {'rev':>3} {'exact':>5} {'s':>6}  verdict")
    for r in results:
        exact = "ok" if r["exact"][1] == 0 and r["exact"][0] else "FAIL"
        verdict = "report" if r["kind"] == "report" and not r["failed"] else \
            ("pass" if not r["failed"] else "FAIL: " + "; ".join(r["failed"]))
        print(f"{r['name']:<22} {r['kind']:<7} {r['irr']['irr_db']:6.1f} {r['irr']['worst_db']:6.1f} "
              f"{r['irr_bank']['irr_db']:6.1f} {r['irr_ls']['irr_db']:6.1f} "
              f"{r['irr_blind']['irr_db']:6.1f} {r['irr_reset']['irr_db']:6.1f} "
              f"{r['mean_field']['end'] if 'mean_field' in r else float('nan'):6.1f} "
              f"{r['least_stable'][0]:+8.1e} "
              f"{r['mean']['i']:+7.3f} {r['mean']['q']:+7.3f} {samples_text(r['settle']):>7} "
              f"{r['blocks']:4d} {r['frozen']:4d} {r['reverts']:3d} {exact:>5} {r['seconds']:6.1f}  "
              f"{verdict}")
    for r in results:
        if "floor" in r:
            f = r["floor"]
            line = f"{r['name']}: tap error power, one-shot (T - 1/2)/N {f['one_shot']:.2e}"
            if "band" in f:
                predicted = ", ".join(f"q={q} white {w:.2e} band {b:.2e}"
                                      for q, w, b in zip(f["shifts"], f["white"], f["band"]))
                line += (f", predicted {predicted}, measured spread {f['measured_spread']:.2e}, "
                         f"bias to the blind point {f['measured_bias']:.2e}")
            else:
                line += f", measured spread {f['measured_spread']:.2e}"
            print(line)
        if "switch_at" in r:
            print(f"{r['name']}: after the switch, worst bank IRR {r['held_worst_bank_irr']:.1f} dB, "
                  "output IRR by 2^20-sample window " + " ".join(f"{v:.1f}" for v in r["held_windows_irr"])
                  + (", tracking throughout" if r["held_tracking"] else ", left tracking"))


def main():
    parser = argparse.ArgumentParser(description="closed-loop image targets on the C model")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--json", help="write every result here")
    parser.add_argument("--model", default=MODEL_SOURCE, help="model source to link")
    parser.add_argument("--build", default="default", choices=sorted(fe.BUILDS))
    parser.add_argument("--mode", default="magnitude", choices=("magnitude", "sign"))
    parser.add_argument("--set", action="append", default=[],
                        help="setting override, e.g. trk.tap_mag=3,3,3 or acq_updates=32")
    parser.add_argument("--only", default="", help="comma-separated case name prefixes")
    parser.add_argument("--samples", type=int, default=SAMPLES)
    parser.add_argument("--switch-samples", type=int, default=SWITCH_SAMPLES)
    parser.add_argument("--measure", type=int, default=MEASURE_SAMPLES)
    parser.add_argument("--fit", type=int, default=MEASURE_SAMPLES,
                        help="samples of the least-squares fit")
    parser.add_argument("--front-end", default="osprey", help="seed name of the front end")
    parser.add_argument("--signal-seed", default="heron")
    parser.add_argument("--order", type=int, default=fe.FILTER_ORDER)
    parser.add_argument("--corner", type=float, default=fe.FILTER_CORNER)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    os.makedirs(args.build_dir, exist_ok=True)
    library = build_library(args.build_dir, args.model)
    prefixes = [p for p in args.only.split(",") if p]
    specs = [s for s in gate_cases() if not prefixes or any(s["name"].startswith(p) for p in prefixes)]
    print(f"build {args.build}, {args.mode} mode, settings "
          + (" ".join(args.set) if args.set else "at reset"), flush=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_case, spec, args, library) for spec in specs]
        results = []
        for spec, run in zip(specs, runs):
            result = run.result()
            print(f"  ran {spec['name']} in {result['seconds']} s "
                  f"(model {result['model_seconds']} s)", flush=True)
            results.append(result)
    print_table(results)
    failed = sum(1 for r in results if r["failed"])
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1, default=float)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
