#!/usr/bin/env python3
"""Calibration algorithm study: candidates, defaults and corner cases."""

from __future__ import annotations

import argparse
import json
import multiprocessing
import os
import sys
import time
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tiadc_loop as tl  # noqa: E402
from tiadc_loop import converter as cv  # noqa: E402

FS_HZ = 5.76e9
MISMATCH_SEED = 7
IMAGE_TARGET = -72.0
OFFSET_TARGET = -85.0


class Constant(cv.Signal):
    def __init__(self, value):
        self.value = float(value)

    def lanes(self, n_words, start_word=0, delays=None):
        return np.full((n_words, tl.LANES), self.value)


# With --sweep-seed every tone is the sweep's: on the bin of its record of
# 2^20 samples, with the phase and the mismatch that the seed draws there.
# --bin-offset then moves it by whole odd bins, which keeps the case and
# draws new window phases.
SWEEP_RECORD_SAMPLES = 1 << 20
sweep_seed = None
bin_offset = 0
first_word = 1024


def tone_case(name, freq, level=-1.0, phase=0.4, detune=True, **extra):
    freq = freq + DETUNE if detune else freq
    seed = MISMATCH_SEED
    if sweep_seed is not None:
        n = SWEEP_RECORD_SAMPLES
        freq = cv.coherent_frequency(freq, n) if detune else round(freq * n) / n
        freq += 2 * bin_offset / n
        phase = float(np.random.default_rng(sweep_seed).uniform(0.0, 2.0 * np.pi))
        seed = sweep_seed
    signal = cv.tone(freq, level, phase)
    return tl.Case(name, lambda update: signal, cv.range_edge_mismatch(seed), freq,
                   level, **extra)


class NoisePair(cv.Signal):
    """Band noise whose skewed and nominal tables are each built once."""

    def __init__(self, seed):
        self.skewed = cv.noise(0.05, 0.40, -6.0, seed=seed, period_words=1 << 18)
        self.nominal = cv.noise(0.05, 0.40, -6.0, seed=seed, period_words=1 << 18)

    def lanes(self, n_words, start_word=0, delays=None):
        source = self.nominal if delays is None else self.skewed
        return source.lanes(n_words, start_word, delays)


def noise_case(name="noise"):
    def signal(update):
        return NoisePair(1000 + update)
    return tl.Case(name, signal, cv.range_edge_mismatch(MISMATCH_SEED), None, -6.0,
                   noise_band=(0.05, 0.40))


def tdd_events(words=12_000_000):
    events = cv.Events()
    events.rx_gaps = [(start + 40_000, 9_000) for start in range(0, words, 61_000)]
    events.agc_steps = [(start + 17_000, 1.5 if (start // 47_000) % 2 else -1.5)
                        for start in range(0, words, 47_000)]
    events.valid_drops = [(start + 5_000, 3) for start in range(0, words, 97_000)]
    return events


def clip_events(words=12_000_000):
    events = cv.Events()
    events.clip_bursts = [(start + 30_000, 2_500, 7.0) for start in range(0, words, 800_000)]
    return events


# Every tone is detuned by 1.4e-5 fs so that no lane sees a short periodic
# sequence of codes, whose fixed quantisation error would read as offset.
DETUNE = 1e-5 * np.sqrt(2.0)

MAIN_TONES = [("t0.02", 0.02), ("t0.05", 0.05), ("t0.10", 0.10), ("t0.13", 0.13),
              ("t0.25+", 0.25 * 1.006), ("t0.25-", 0.25 * 0.994), ("t3fs/32", 3 / 32),
              ("t5fs/32", 5 / 32), ("t0.31", 0.31), ("t0.40", 0.40)]


def corner_cases():
    cases = [
        tone_case("on 3fs/16", 3 / 16, detune=False),
        tone_case("0.49 fs", 0.49),
        tl.Case("fs/2 48 LSB", lambda update: cv.Tone(0.5, 48.0, np.pi / 2),
                cv.range_edge_mismatch(MISMATCH_SEED), 0.5, 20 * np.log10(48 / 2048)),
        tone_case("5fs/32", 5 / 32, detune=False),
        tone_case("fs/16+101kHz", 1 / 16 + 101e3 / FS_HZ, detune=False),
        tone_case("fs/16+101kHz preload", 1 / 16 + 101e3 / FS_HZ, detune=False, preload=True),
        tone_case("-0.6 dBFS", 0.13, level=-0.6),
        tone_case("skew step", 0.10, step_after=(20, 5, 0.5 * cv.PS)),
        tone_case("TDD+AGC", 0.13, events=tdd_events()),
        tone_case("t0.13 W=14", 0.13, log_windows=14),
        tone_case("t0.40 W=14", 0.40, log_windows=14),
    ]
    dc = Constant(300.0)
    clip_tone = cv.tone(0.13 + DETUNE, -2.0, 0.4)
    cases.append(tl.Case("clip+DC", lambda update: clip_tone + dc,
                         cv.range_edge_mismatch(MISMATCH_SEED), 0.13 + DETUNE, -2.0,
                         events=clip_events()))
    return cases


CANDIDATES = {
    "plain/plain": dict(skew_stat="plain", gain_stat="plain"),
    "gaincomp/plain": dict(skew_stat="gaincomp", gain_stat="plain"),
    "cancel/plain": dict(skew_stat="cancel", gain_stat="plain"),
    "gaincomp/annih": dict(skew_stat="gaincomp", gain_stat="annih"),
    "cancel/annih": dict(skew_stat="cancel", gain_stat="annih"),
}

# Double-precision references, meaningful for a single tone only
REFERENCES = {
    "LS full": dict(joint="ls_full"),
    "LS cancel": dict(joint="ls_cancel"),
}


def steps(offset, loop, step_max):
    """Step configuration (start, final, gear updates) of the offset and the other loops."""
    first = tl.StepCfg(*offset, step_max=step_max)
    other = tl.StepCfg(*loop, step_max=step_max)
    return (first, other, replace(other))


CHOSEN_STEPS = steps((1, 6, 4), (1, 7, 4), 1024)
GEARS = {
    "2-5/8 all": steps((2, 5, 8), (2, 5, 8), 256),
    "1-6/5 all": steps((1, 6, 5), (1, 6, 5), 1024),
}


def summarise(rows):
    image = [r["image_dbfs"] for r in rows]
    offset = [r["offset_dbfs"] for r in rows]
    pick = {n: (image[n - 1], offset[n - 1]) for n in (1, 5, 10, 20, 30, 40) if n <= len(rows)}
    reasons = [r["reasons"] for r in rows]
    return dict(pick=pick, image_last=image[-1], offset_last=offset[-1],
                image_best_late=max(image[-5:]), offset_worst_late=max(offset[-5:]),
                reasons=reasons, rows=rows)


def fft_check(case, cal, mismatch, words=1 << 14):
    """Spurs of the corrected output for the final coefficients, coherent tone."""
    n = words * tl.LANES
    freq = cv.coherent_frequency(case.freq_fs, n)
    amp = cv.dbfs_to_amplitude(case.level_dbfs)
    signal = cv.Tone(freq, amp, 0.3)
    data = cv.adc_words(signal, words + 2, mismatch).astype(np.int64)
    y = tl.correct_stream(data, cal.offset, cal.gain, cal.skew)[1:-1].reshape(-1) / 4.0
    spectrum = np.fft.rfft(y) / (n / 2)
    bins = np.abs(spectrum)
    fund = int(round(freq * n))
    image_bins, offset_bins = set(), set()
    for k in range(1, tl.LANES):
        for nu in (freq + k / 16, -freq + k / 16):
            nu %= 1.0
            if nu > 0.5:
                nu = 1 - nu
            image_bins.add(int(round(nu * n)))
    for k in range(1, 9):
        offset_bins.add(int(round(k / 16 * n)))
    image_bins -= {fund}
    offset_bins -= {fund}
    image = 20 * np.log10(max(bins[b] for b in image_bins) / cv.FULL_SCALE)
    offset = 20 * np.log10(max(bins[b] * (1 if b < n // 2 else 0.5) for b in offset_bins)
                           / cv.FULL_SCALE)
    return dict(image_dbfs=float(image), offset_dbfs=float(offset), freq=freq)


# Corner cases with a tone away from k fs/32, where the first-order bound applies
BOUND_CORNERS = ("fs/16+101kHz", "-0.6 dBFS", "skew step", "TDD+AGC",
                 "t0.13 W=14", "t0.40 W=14", "clip+DC")


def blind_response(freq_fs):
    """Lane errors that one unit of each window-phase component leaves in an exact inverse.

    The inverse solves the tone statistics for the thirty relative gains and
    delays, the tone amplitude and the tone frequency. The window-phase term is
    not a parameter, so whatever of it the statistics cannot tell from a
    mismatch ends up in the solution.
    """
    w = 2 * np.pi * freq_fs
    zero = np.zeros(2 * tl.LANES)
    basis = np.linalg.svd(np.ones((1, tl.LANES)))[2][1:].T
    step = 1e-6
    columns = []
    for part in (0, 1):
        for k in range(tl.LANES - 1):
            d = np.zeros(2 * tl.LANES)
            d[part * tl.LANES:(part + 1) * tl.LANES] = basis[:, k] * step
            columns.append((tl.tone_statistics(d, w) - tl.tone_statistics(-d, w)) / (2 * step))
    columns.append((tl.tone_statistics(zero, w, amplitude=1 + step)
                    - tl.tone_statistics(zero, w, amplitude=1 - step)) / (2 * step))
    columns.append((tl.tone_statistics(zero, w + step) - tl.tone_statistics(zero, w - step))
                   / (2 * step))
    jacobian = np.column_stack(columns)
    phase = np.column_stack([tl.tone_statistics(zero, w, phase_sum=1.0, windows=0.0),
                             tl.tone_statistics(zero, w, phase_sum=1j, windows=0.0)])
    coords = np.linalg.solve(jacobian, phase)[:2 * (tl.LANES - 1)]
    half = tl.LANES - 1
    return basis @ coords[:half], basis @ coords[half:]


def gear_weights(step: tl.StepCfg, updates: int) -> np.ndarray:
    """Share of each update's error in the coefficient after the last update,
    for a loop of unit gain on the gear schedule of `step`."""
    shifts = [min(step.shift_start + u // max(step.gear_updates, 1), step.shift_final)
              for u in range(updates)]
    kept = np.cumprod([1.0 - 2.0 ** -s for s in shifts[::-1]])[::-1]
    return np.array([2.0 ** -s for s in shifts]) * np.append(kept[1:], 1.0)


def window_schedule(start, delay, updates, windows):
    """Window words of every accumulation, every candidate qualified."""
    spacings = tl.lfsr_spacings(updates * windows)
    out = []
    for update in range(updates):
        steps = spacings[update * windows:(update + 1) * windows - 1]
        words = start + np.concatenate([[0], np.cumsum(steps)])
        out.append(words)
        start = int(words[-1]) + delay + 2
    return out


def phase_scan(case, bins, updates=40, windows=1 << 12):
    """Gear-weighted mean of the window-phase sum S / N over the updates, for
    the tone moved by -bins..bins odd record bins, at each engine's commit."""
    weights = gear_weights(CHOSEN_STEPS[1], updates)
    n = SWEEP_RECORD_SAMPLES
    freqs = case.freq_fs + 2 * np.arange(-bins, bins + 1) / n
    result = {}
    for label, delay in (("word-serial", tl.COMMIT_DELAY), ("full-width", tl.FULL_WIDTH_COMMIT_DELAY)):
        total = np.zeros(freqs.size, dtype=complex)
        for weight, words in zip(weights, window_schedule(first_word, delay, updates, windows)):
            total += weight * np.exp(4j * np.pi * np.outer(freqs, tl.LANES * words)).mean(axis=1)
        result[label] = np.abs(total)
    return result


def tone_bound(case, updates):
    """Image left by the window-phase term after ideal averaging of all updates.

    The statistics are normalised to a mean lane power of one, where a window
    phase sum S over N windows enters as 2 S / N.
    """
    gain_unit, delay_unit = blind_response(case.freq_fs)
    w16 = 2 * np.pi * case.freq_fs * tl.LANES
    sums = []
    for data in updates:
        words = data.window_words + data.start - 1
        sums.append(2 * np.exp(2j * w16 * words).sum() / words.size)
    mean = np.mean(sums)
    gain = gain_unit @ np.array([mean.real, mean.imag])
    delay = delay_unit @ np.array([mean.real, mean.imag])
    realised = tl.image_spur_dbfs(gain, delay, case.freq_fs, case.level_dbfs)

    # The same for window phases drawn at random, as a median over draws
    rng = np.random.default_rng(11)
    scale = np.sqrt(2.0 / (updates[0].window_words.size * len(updates)))
    draws = []
    for _ in range(400):
        s = scale * rng.standard_normal(2)
        draws.append(tl.image_spur_dbfs(gain_unit @ s, delay_unit @ s, case.freq_fs,
                                        case.level_dbfs))
    return dict(realised=float(realised), random_median=float(np.median(draws)),
                phase_rms=float(np.sqrt(np.mean(np.abs(sums) ** 2)) / 2
                                * np.sqrt(updates[0].window_words.size)))


def noise_bound(case, updates, points=64):
    """Image left by the best unbiased estimate from the statistics, band noise.

    Every window is taken as an independent Gaussian vector of seventeen
    samples. The covariance of its 32 products follows from the noise
    autocorrelation, and the Fisher information of all windows of all updates
    gives the smallest covariance of the lane gains and delays that any
    unbiased estimator can reach.
    """
    lo, hi = case.noise_band

    def corr(lag):
        lag = np.asarray(lag, dtype=np.float64)
        safe = np.where(lag == 0, 1.0, lag)
        value = (np.sin(2 * np.pi * hi * safe) - np.sin(2 * np.pi * lo * safe)) \
            / (2 * np.pi * (hi - lo) * safe)
        return np.where(lag == 0, 1.0, value)

    def means(x):
        g = np.append(x[:tl.LANES], x[0])
        t = np.append(x[tl.LANES:2 * tl.LANES], x[tl.LANES])
        amp = 1 + g
        pos = np.arange(tl.LANES + 1) + t
        out = [amp[l] ** 2 for l in range(tl.LANES)]
        out += [amp[l] * amp[l + 1] * corr(pos[l + 1] - pos[l]) for l in range(tl.LANES)]
        return np.array(out) * (1 + x[-1])

    pairs = [(l, l) for l in range(tl.LANES)] + [(l, l + 1) for l in range(tl.LANES)]
    lag = np.arange(tl.LANES + 1)
    r = corr(np.abs(lag[:, None] - lag[None, :]))
    cov = np.array([[r[a, c] * r[b, d] + r[a, d] * r[b, c] for c, d in pairs] for a, b in pairs])
    basis = np.linalg.svd(np.ones((1, tl.LANES)))[2][1:].T
    step = 1e-6
    columns = []
    for part in (0, 1):
        for k in range(tl.LANES - 1):
            d = np.zeros(2 * tl.LANES + 1)
            d[part * tl.LANES:(part + 1) * tl.LANES] = basis[:, k] * step
            columns.append((means(d) - means(-d)) / (2 * step))
    d = np.zeros(2 * tl.LANES + 1)
    d[-1] = step
    columns.append((means(d) - means(-d)) / (2 * step))
    jacobian = np.column_stack(columns)
    windows = updates[0].window_words.size * len(updates)
    fisher = windows * jacobian.T @ np.linalg.solve(cov, jacobian)
    bound = np.linalg.inv(fisher)[:-1, :-1]
    half = tl.LANES - 1
    to_lanes = np.zeros((2 * tl.LANES, 2 * half))
    to_lanes[:tl.LANES, :half] = basis
    to_lanes[tl.LANES:, half:] = basis
    lane_cov = to_lanes @ bound @ to_lanes.T
    power = np.zeros(tl.LANES)
    dft = np.exp(-2j * np.pi * np.outer(np.arange(tl.LANES), np.arange(tl.LANES)) / tl.LANES)
    for f in np.linspace(lo, hi, points):
        mix = np.hstack([np.eye(tl.LANES), 1j * 2 * np.pi * f * np.eye(tl.LANES)])
        err_cov = mix @ lane_cov @ mix.conj().T
        power += np.real(np.einsum("kl,lm,km->k", dft, err_cov, dft.conj())) / tl.LANES ** 2
    power /= points
    return dict(realised=float(case.level_dbfs + 10 * np.log10(power[1:].max())))


def estimation_bound(case, updates):
    if case.freq_fs is None:
        return noise_bound(case, updates)
    return tone_bound(case, updates)


def run_case(job):
    case_name, kind, configs, do_fft, bound = job
    case = build_case_by_name(case_name)
    started = time.time()
    base = tl.Config(log_windows=case.log_windows or 12)

    # The commit cycle decides where every later accumulation starts, so each
    # commit delay gets its own windows
    built_for = {}

    def updates_for(cfg):
        if cfg.commit_delay not in built_for:
            built_for[cfg.commit_delay] = tl.build_case(
                case, replace(base, commit_delay=cfg.commit_delay), start=first_word)
        return built_for[cfg.commit_delay]

    updates = updates_for(base)
    built = time.time() - started
    results = {}
    for label, cfg in configs:
        cfg = replace(cfg, log_windows=base.log_windows)
        cal, rows = tl.run(case, cfg, updates_for(cfg))
        entry = summarise(rows)
        entry["gear"] = [s.gear for s in cal.loops]
        entry["health"] = [dict(converged=s.converged, diverged=s.diverged, clamped=s.clamped,
                                updates=s.updates, last_step=s.last_step, reason=s.reason)
                           for s in cal.loops]
        entry["offset_mean_coef"] = float(np.mean(cal.offset))
        entry["coef"] = dict(offset=list(cal.offset), gain=list(cal.gain), skew=list(cal.skew))
        if do_fft and case.freq_fs is not None and label.endswith("*"):
            entry["fft"] = fft_check(case, cal, updates[-1].mismatch)
        results[label] = entry
    if bound and (kind == "main" or case_name in BOUND_CORNERS):
        results["bound"] = estimation_bound(case, updates)
    return case_name, kind, results, dict(build_s=built, total_s=time.time() - started)


_CASES = {}


def build_case_by_name(name):
    if not _CASES:
        for label, freq in MAIN_TONES:
            _CASES[label] = tone_case(label, freq)
        _CASES["noise"] = noise_case()
        for case in corner_cases():
            _CASES[case.name] = case
    return _CASES[name]


def jobs(chosen: tl.Config, arith: str = "old"):
    build_case_by_name("noise")
    out = []
    main = ["noise"] + [label for label, _ in MAIN_TONES]
    word = replace(chosen, arith="word")
    if arith == "both":
        # A second dither seed on the old arithmetic shows how far a figure
        # moves with the noise of the loop alone, and the old arithmetic with
        # the full-width engine's commit cycle is that engine as the sweep ran it
        configs = [("old", chosen), ("new", word), ("seed", replace(chosen, dither_seed=0x1234)),
                   ("engine", replace(chosen, commit_delay=tl.FULL_WIDTH_COMMIT_DELAY))]
        return [(name, "main", configs, False, False) for name in main + ["skew step"]]

    # The candidates keep the wide arithmetic, the chosen algorithm takes the one asked for
    final = word if arith == "new" else chosen
    for name in main:
        configs = [(label, replace(chosen, **kw)) for label, kw in CANDIDATES.items()]
        if name != "noise":
            configs += [(label, replace(chosen, **kw)) for label, kw in REFERENCES.items()]
        configs += [(f"gear {label}", replace(chosen, steps=value))
                    for label, value in GEARS.items()]
        configs.append(("chosen*", final))
        out.append((name, "main", configs, True, True))
    for case in corner_cases():
        configs = [("chosen*", final)]
        if case.name == "5fs/32":
            configs.append(("no spread test", replace(final, spread_test=False)))
            configs.append(("LS cancel, no spread test",
                            replace(chosen, spread_test=False, joint="ls_cancel")))
        if case.name == "-0.6 dBFS":
            configs.append(("discard at level", replace(final, saturate_tap=False)))
        if case.name.startswith("fs/16+101kHz"):
            configs.append(("no concentration test", replace(final, conc_detector=False)))
        if case.name == "skew step":
            configs.append(("offset step mean >> 4", replace(final, offset_zero_sum=False)))
        if case.name in ("TDD+AGC", "clip+DC"):
            configs.append(("global gear", replace(final, gear_per_loop=False)))
        out.append((case.name, "corner", configs, True, True))
    return out


def chosen_config() -> tl.Config:
    return tl.Config(skew_stat="gaincomp", gain_stat="plain", steps=CHOSEN_STEPS)


def fmt(value):
    return f"{value:.1f}"


def late(entry, key, count=10):
    values = np.array([row[key] for row in entry["rows"][-count:]])
    mean = 10 * np.log10(np.mean(10 ** (values / 10)))
    return mean, values.max()


def write_report(results, path):
    lines = []
    for name, (kind, entries, timing) in results.items():
        lines.append(f"case {name} ({kind}), stimulus built in {timing['build_s']:.0f} s")
        for label, entry in entries.items():
            if label == "bound":
                figures = " ".join(f"{key} {fmt(value)}" for key, value in entry.items())
                lines.append(f"  {'bound':24s} {figures}")
                continue
            pick = " ".join(f"u{n}:{fmt(i)}/{fmt(o)}" for n, (i, o) in entry["pick"].items())
            reasons = entry["reasons"][-1]
            fft = entry.get("fft")
            extra = f" fft {fmt(fft['image_dbfs'])}/{fmt(fft['offset_dbfs'])}" if fft else ""
            final = entry["rows"][-1]
            if "image_gain_dbfs" in final:
                extra += (f" image of gain/skew alone {fmt(final['image_gain_dbfs'])}/"
                          f"{fmt(final['image_skew_dbfs'])}")
            lines.append(f"  {label:24s} image/offset dBFS {pick}  late worst "
                         f"{fmt(entry['image_best_late'])}/{fmt(entry['offset_worst_late'])}"
                         f"  reasons {reasons} gear {entry['gear']}{extra}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return lines


def list_table(title, header, rows, widths=None):
    out = [f".. list-table:: {title}", "   :header-rows: 1"]
    if widths:
        out.append("   :widths: " + " ".join(str(w) for w in widths))
    out.append("")
    for row in [header] + rows:
        out.append(f"   * - {row[0]}")
        out.extend(f"     - {cell}" for cell in row[1:])
    return out + [""]


def reason_text(codes):
    names = [tl.REASON_NAMES[c] for c in codes]
    return ", ".join(names)


def write_rst(results, path):
    """Result tables in reStructuredText for the algorithm document."""
    main = [(n, e) for n, (k, e, t) in results.items() if k == "main"]
    corner = [(n, e) for n, (k, e, t) in results.items() if k == "corner"]
    updates = (1, 5, 10, 20, 30, 40)
    out = []
    for key, what in (("image_dbfs", "Image spur"), ("offset_dbfs", "Offset spur")):
        rows = []
        for name, entries in main:
            entry = entries["chosen*"]
            values = [fmt(entry["rows"][n - 1][key]) for n in updates]
            mean, worst = late(entry, key)
            rows.append([name] + values + [fmt(mean), fmt(worst)])
        out += list_table(f"{what} of the chosen algorithm (dBFS) after n updates",
                          ["Case"] + [f"n = {n}" for n in updates]
                          + ["31..40 mean", "31..40 worst"], rows)
    labels = list(CANDIDATES) + list(REFERENCES) + [f"gear {g}" for g in GEARS] + ["chosen*"]
    for key, what in (("image_dbfs", "Image spur"), ("offset_dbfs", "Offset spur")):
        rows = []
        for name, entries in main:
            cells = []
            for label in labels:
                if label not in entries:
                    cells.append("n/a")
                    continue
                rows_of = entries[label]["rows"]
                mean, _ = late(entries[label], key)
                cells.append(f"{fmt(rows_of[9][key])} / {fmt(rows_of[19][key])} / "
                             f"{fmt(mean)}")
            rows.append([name] + cells)
        out += list_table(f"{what} (dBFS) per candidate: n = 10 / n = 20 / mean of "
                          "updates 31 to 40", ["Case"] + [label.rstrip("*") for label in labels],
                          rows)
    rows = []
    for name, entries in main + [(n, e) for n, e in corner if n in BOUND_CORNERS]:
        bound = entries["bound"]
        mean, _ = late(entries["chosen*"], "image_dbfs")
        rows.append([name, fmt(bound["realised"]),
                     fmt(bound["random_median"]) if "random_median" in bound else "n/a",
                     f"{bound['phase_rms']:.2f}" if "phase_rms" in bound else "n/a",
                     fmt(mean)])
    out += list_table("Estimation bound of the image spur after 40 updates (dBFS)",
                      ["Case", "Bound, this run", "Bound, random window phases",
                       "rms of S over sqrt(N)", "Chosen, 31..40 mean"], rows)
    rows = []
    for name, entries in corner:
        for label, entry in entries.items():
            if label == "bound":
                continue
            final = entry["rows"][-1]
            rows.append([name, label.rstrip("*"), reason_text(final["reasons"]),
                         fmt(final["image_dbfs"]), fmt(final["offset_dbfs"]),
                         ", ".join(str(k) for k in entry["gear"])])
    out += list_table("Corner cases after 40 updates",
                      ["Case", "Variant", "Reasons of the last update (offset, gain, skew)",
                       "Image (dBFS)", "Offset (dBFS)", "Learned updates"], rows)
    rows = []
    for name, entries in main + corner:
        entry = entries.get("chosen*")
        if entry and "fft" in entry:
            final = entry["rows"][-1]
            rows.append([name, fmt(final["image_dbfs"]), fmt(entry["fft"]["image_dbfs"]),
                         fmt(final["offset_dbfs"]), fmt(entry["fft"]["offset_dbfs"])])
    out += list_table("First-order theory against the FFT of the corrected output "
                      "(dBFS, after update 40)",
                      ["Case", "Image, theory", "Image, FFT", "Offset, theory",
                       "Offset, FFT"], rows)
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


def write_comparison(results, path):
    """Old against new arithmetic after the last update and over the last ten,
    with the old arithmetic on a second dither seed as the yardstick."""
    out = []
    worst = -np.inf
    updates = len(next(iter(results.values()))[1]["old"]["rows"])
    for title, pick in ((f"after update {updates}", lambda entry, key: entry["rows"][-1][key]),
                        (f"mean of updates {updates - 9} to {updates}",
                         lambda entry, key: late(entry, key)[0])):
        rows = []
        for name, (_, entries, _) in results.items():
            cells = [name]
            for key in ("image_dbfs", "offset_dbfs"):
                old = pick(entries["old"], key)
                new = pick(entries["new"], key)
                seed = pick(entries["seed"], key)
                engine = pick(entries["engine"], key)
                cells += [fmt(old), fmt(new), f"{new - old:+.1f}", f"{seed - old:+.1f}",
                          fmt(engine)]
                worst = max(worst, new - old)
            rows.append(cells)
        out += list_table(f"Old and new update arithmetic, {title} (dBFS)",
                          ["Case", "Image, old", "Image, new", "Difference", "Second seed",
                           "Image, full-width engine", "Offset, old", "Offset, new",
                           "Difference", "Second seed", "Offset, full-width engine"], rows)
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")
    return out, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/study")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cases", nargs="*", help="only these case names")
    parser.add_argument("--arith", choices=("old", "new", "both"), default="old",
                        help="update arithmetic of the chosen algorithm: the full-width form, "
                        "the word-serial form, or both side by side on the main cases")
    parser.add_argument("--sweep-seed", type=int,
                        help="tones as the sweep plays them: on its record's bin, with the tone "
                        "phase and range-edge mismatch of this seed")
    parser.add_argument("--bin-offset", type=int, default=0,
                        help="with --sweep-seed, move every tone by this many odd record bins")
    parser.add_argument("--first-word", type=int, default=1024,
                        help="word of the first candidate of the first accumulation")
    parser.add_argument("--phase-scan", type=int, default=0, metavar="BINS",
                        help="only print the gear-weighted window-phase mean of each case at both "
                        "engines' commit cycles, for the tone and BINS odd record bins either side")
    parser.add_argument("--tables", action="store_true",
                        help="only rewrite the tables from an earlier results.json")
    args = parser.parse_args()
    global sweep_seed, bin_offset, first_word
    sweep_seed = args.sweep_seed
    bin_offset = args.bin_offset
    first_word = args.first_word
    os.makedirs(args.out, exist_ok=True)
    if args.phase_scan:
        for name in args.cases or [label for label, _ in MAIN_TONES]:
            case = build_case_by_name(name)
            scan = phase_scan(case, args.phase_scan)
            a, b = scan["word-serial"], scan["full-width"]
            middle = args.phase_scan
            print(f"{name}: gear-weighted |S|/N over {a.size} tones, x 1e3: word-serial commit "
                  f"rms {1e3 * np.sqrt(np.mean(a ** 2)):.2f} median {1e3 * np.median(a):.2f} "
                  f"this tone {1e3 * a[middle]:.2f}; full-width commit rms "
                  f"{1e3 * np.sqrt(np.mean(b ** 2)):.2f} median {1e3 * np.median(b):.2f} "
                  f"this tone {1e3 * b[middle]:.2f}; word-serial larger at {int(np.sum(a > b))}")
        return
    if args.tables:
        with open(os.path.join(args.out, "results.json")) as handle:
            stored = json.load(handle)
        results = {name: (v["kind"], v["entries"], v["timing"]) for name, v in stored.items()}
        write_report(results, os.path.join(args.out, "report.txt"))
        if args.arith == "both":
            print("\n".join(write_comparison(results, os.path.join(args.out, "comparison.rst"))[0]))
        else:
            write_rst(results, os.path.join(args.out, "results.rst"))
        return

    work = jobs(chosen_config(), args.arith)
    if args.cases:
        work = [job for job in work if job[0] in args.cases]
        if not work:
            parser.error("no case matches")
    started = time.time()
    results = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for name, kind, entries, timing in pool.imap_unordered(run_case, work):
            results[name] = (kind, entries, timing)
            print(f"{name}: done after {time.time() - started:.0f} s", flush=True)
    order = [job[0] for job in work]
    results = {name: results[name] for name in order}
    with open(os.path.join(args.out, "results.json"), "w") as handle:
        json.dump({name: dict(kind=k, entries=e, timing=t) for name, (k, e, t) in results.items()},
                  handle, indent=1, default=float)
    for line in write_report(results, os.path.join(args.out, "report.txt")):
        print(line)
    if args.arith == "both":
        table, worst = write_comparison(results, os.path.join(args.out, "comparison.rst"))
        print("\n".join(table))
        print(f"largest loss of the new arithmetic: {worst:+.1f} dB")
    else:
        write_rst(results, os.path.join(args.out, "results.rst"))
    print(f"study finished in {time.time() - started:.0f} s")


if __name__ == "__main__":
    main()
