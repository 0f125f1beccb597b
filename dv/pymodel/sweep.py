#!/usr/bin/env python3
"""Convergence of the RTL in TRACK from range-edge mismatch, its output spurs measured by FFT."""

from __future__ import annotations

import argparse
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))

import converter as cv  # noqa: E402
import correction as cr  # noqa: E402
import spurs as sp  # noqa: E402
from known import KnownError, NamedChecks, judge, read_known_checks  # noqa: E402

# Performance limits of the calibration algorithm after 40 updates at W = 12
IMAGE_TARGET_DBFS = -72.0
OFFSET_TARGET_DBFS = -85.0
UPDATES = 40
LOG_WINDOWS = 12

TONE_DBFS = -1.0
NOISE_DBFS = -6.0
NOISE_BAND = (0.05, 0.40)
FS_HZ = 5.76e9

# Every tone sits 1.4e-5 fs above its nominal frequency, as in the study, and
# then on the nearest odd bin of the record. The tones near 3 fs/32 and 5 fs/32
# would otherwise repeat every 32 samples, and each lane would learn the
# fixed quantisation error of its few codes as offset.
DETUNE = 1e-5 * np.sqrt(2.0)

# Every stimulus file is a whole number of records long and is played
# cyclically, so the tone or the noise is continuous over the wrap and over a
# switch of file. The first two record words are dropped: the first takes r
# of the word before the commit in lanes 0 to 7.
RECORD_WORDS = 1 << 16
RECORD_GUARD = 2

# A measured spur agrees with first-order theory when the magnitudes differ by
# less than 10 % of the prediction plus a -106 dBFS component, the rule of the
# path's oracle. The theory is the double-precision correction path for the
# true mismatch and the committed coefficients, so what it leaves out is the
# rounding of the converter and the path, which puts signal-correlated error
# of about -114 dBFS into the spur bins, and for noise the estimation error of
# the FFT regression over the band.
#
# Two measurements have a higher floor, which the same bit-exact path with
# coefficients for the known mismatch shows. Band noise, whose image bands
# come from a regression over gated samples, reads up to -97 dBFS there
# against a prediction under -103 dBFS. A tone on the fs/16 grid gives every
# lane a constant input, so the rounding of each lane is fixed rather than
# averaged, and the bins differ from the prediction by up to -92 dBFS.
AGREE_RELATIVE = 0.10
AGREE_FLOOR_DBFS = -106.0
NOISE_FLOOR_DBFS = -94.0
ON_GRID_FLOOR_DBFS = -90.0

# The window-phase term leaves a residual that changes with every run like a
# complex Gaussian, so the spur of two runs that differ only in their window
# phases is a ratio of two Rayleigh amplitudes, which exceeds x with
# probability 1 / (1 + x^2). A case with events is compared with the same case
# without them at a 1 % false-alarm rate, x = 10 or 20 dB.
EVENT_TOLERANCE_DB = 20.0

# The restored set is the saved one and the stimulus is periodic, so the
# record after the restore is the same stream and its spurs the same figures
POWER_CYCLE_TOLERANCE_DB = 0.01

# A loop that learns must cut its lanes' rms residual by at least this much
# from the zero start set (the targets need about 40 dB)
CONVERGE_DB = 20.0

# Updates in TRACK after the restore, which must all run in the final gears.
# Before and after the power cycle the loops step at their final gears on the
# same stimulus, so their largest steps come from the same window-phase noise,
# while a loop left in gear 0 would step 32 to 64 times further.
RESTORED_UPDATES = 4
FINAL_GEAR = 5 | 6 << 8 | 6 << 16
RESTORED_STEP_FACTOR = 2

SIM_TIMEOUT_S = 1800
FLAG_VALID, FLAG_RX_WINDOW, FLAG_AGC_STEP = 1, 2, 4
REASONS = {0: "learned", 1: "disabled", 2: "mode", 3: "low power", 4: "clipping",
           5: "offset tone", 6: "spread", 7: "near fs/2", 8: "near DC", 9: "snapshot lock"}
LOOPS = ("offset", "gain", "skew")

# Checks a known-issues line can name. A failed run or theory check is never
# excused, because either means the harness or the RTL is not what the figures
# describe.
LISTABLE = {"image", "offset", "signal", "hold", "events", "power_cycle",
            "image_reference", "offset_reference"}
LISTABLE |= {f"{loop}_frozen" for loop in LOOPS} | {f"{loop}_convergence" for loop in LOOPS}


class CaseError(Exception):
    pass


@dataclass
class Spec:
    name: str
    nominal: float | None          # tone frequency in fs, None for noise
    detune: bool = True
    events: str = ""               # tdd or clip
    skew_step: tuple | None = None  # (after update, lane, ps)
    frozen: dict = field(default_factory=dict)    # loop -> reason in every update
    converge: tuple = ()           # loops whose residual must fall by CONVERGE_DB
    reference: str = ""            # case whose spurs bound this one's
    targets: bool = True
    power_cycle: bool = False      # snapshot, rst_n and restore after the last update
    prelude: tuple | None = None   # (tone in fs, updates) run before the case's own updates


SPECS = [Spec(f"t{label}", freq) for label, freq in (
    ("0.02", 0.02), ("0.05", 0.05), ("0.10", 0.10), ("0.13", 0.13),
    ("0.25-", 0.25 * 0.994), ("0.25+", 0.25 * 1.006), ("3fs32", 3 / 32), ("5fs32", 5 / 32),
    ("0.31", 0.31), ("0.40", 0.40))]
SPECS.append(Spec("noise", None))
SPECS += [
    # Exactly on 3 fs/16: offset test for the offset loop, spread test for
    # gain and skew, whose window phase never moves
    Spec("on3fs16", 3 / 16, detune=False, targets=False,
         frozen={"offset": 5, "gain": 6, "skew": 6}),
    # About 101 kHz above fs/16: the concentration test holds the offset loop
    Spec("fs16+101k", 1 / 16 + 101e3 / FS_HZ, detune=False, targets=False,
         frozen={"offset": 5}, converge=("gain", "skew")),
    Spec("t0.49", 0.49, targets=False, frozen={"skew": 7}, converge=("offset", "gain")),
    Spec("skew_step", 0.10, skew_step=(20, 5, 0.5), targets=False, reference="t0.10"),
    Spec("tdd_agc", 0.13, events="tdd", targets=False, reference="t0.13"),
    Spec("clip", 0.13, events="clip", targets=False, reference="t0.13"),
    Spec("power_cycle", 0.13, targets=False, power_cycle=True),
    # 40 updates on a 0.02 fs tone, where the skew statistic is weak and
    # noisy, and then the 0.13 fs case: the walk near DC must not cost the
    # later tone more than a second draw of its window phases would
    Spec("loop_skew_walk", 0.13, prelude=(0.02, UPDATES), targets=False, reference="t0.13"),
]
SPEC_BY_NAME = {spec.name: spec for spec in SPECS}

# Events inside accumulations: receive gaps of 9,000 words every 61,000, AGC
# steps of 1.5 dB every 47,000 and three-word valid drops every 97,000 words.
# Clipping: a +7 dB burst of 100,000 words, long enough to clip more than a
# quarter of the windows of an accumulation that holds most of it, and short
# +7 dB bursts of 2,500 words that must not freeze anything.
TDD_RECORDS = 8
CLIP_RECORDS = 16

# The loops of the noise case learn on independent noise realisations, one
# per record, with the bins on k fs/16 kept, so the lane means see the
# noise's own content at k fs/16 as a band noise that never repeats would
# show it. A single periodic realisation with those bins emptied would hide
# that content from the offset loop and flatter its figure by about 15 dB.
# The file of 48 records repeats after about 16 updates.
NOISE_RECORDS = 48
NOISE_TRAINING_SEED = 1000
LONG_BURST = (200_000, 100_000)
SHORT_BURSTS = 2_500
SHORT_BURST_EVERY = 300_000
BURST_DB = 7.0
MAX_SPACING = 63


def tdd_events(words: int) -> cv.Events:
    events = cv.Events()
    events.rx_gaps = [(start + 40_000, 9_000) for start in range(0, words - 50_000, 61_000)]
    steps = [(start + 17_000, 1.5 if (start // 47_000) % 2 else -1.5)
             for start in range(0, words - 20_000, 47_000)]
    if sum(step for _, step in steps) != 0.0:
        steps.pop()
    events.agc_steps = steps
    events.valid_drops = [(start + 5_000, 3) for start in range(0, words - 10_000, 97_000)]
    return events


def clip_events(words: int) -> cv.Events:
    events = cv.Events()
    events.clip_bursts = [(*LONG_BURST, BURST_DB)]
    events.clip_bursts += [(start, SHORT_BURSTS, BURST_DB)
                           for start in range(500_000, words - SHORT_BURSTS, SHORT_BURST_EVERY)]
    return events


# Theory from the specification's correction path in double precision


def applied(coef: cr.Coefficients):
    """Gain and skew as the lanes apply them, two bits coarser than the bank."""
    return (coef.gain >> 2) * 2.0 ** -14, (coef.skew >> 2) * 2.0 ** -16


def lane_error(mismatch: cv.Mismatch, coef: cr.Coefficients, freqs) -> np.ndarray:
    """Complex error of each corrected lane for e^(j w m), shape (..., 16).

    Lane k samples at m + tau[k] with gain (1 + g[k]), the path applies
    (1 + ga[k]) and subtracts ta[k] D / 256, where the differentiator sees the
    neighbours' own gain and delay:

        e[k] = a[k] e^(j w tau[k]) - 1
               - ta[k] / 256 * sum_j h_j (a[k+j] e^(j w (j + tau[k+j]))
                                         - a[k-j] e^(j w (-j + tau[k-j])))
        a[k] = (1 + g[k]) (1 + ga[k])

    To first order this is g[k] + ga[k] + j w (tau[k] - ta[k] D(w) / (256 w)).
    """
    gain, skew = applied(coef)
    w = 2.0 * np.pi * np.asarray(freqs, dtype=np.float64)[..., None]
    lanes = np.arange(cv.LANES)
    sampled = (1.0 + mismatch.gain) * (1.0 + gain) * np.exp(1j * w * mismatch.skew_ts)
    slope = np.zeros(np.broadcast_shapes(w.shape, (cv.LANES,)), dtype=np.complex128)
    for j, h in enumerate(cr.DIFF_TAPS, start=1):
        slope += h * (sampled[..., (lanes + j) % cv.LANES] * np.exp(1j * w * j)
                      - sampled[..., (lanes - j) % cv.LANES] * np.exp(-1j * w * j))
    return sampled - skew * slope / 256.0 - 1.0


def residual_offset(mismatch: cv.Mismatch, coef: cr.Coefficients) -> np.ndarray:
    """Lane offsets at the output in input LSB.

    The lane scales the converter offset by its gain correction and subtracts
    its offset coefficient. The path's rounding adds the mean of its dropped
    columns (correction.path_offset), and the skew product takes the
    differentiator of the lane offset pattern.
    """
    gain, skew = applied(coef)
    u = mismatch.offset_lsb * (1.0 + gain) - coef.offset * cr.OFFSET_LSB
    lanes = np.arange(cv.LANES)
    slope = sum(h * (u[(lanes + j) % cv.LANES] - u[(lanes - j) % cv.LANES])
                for j, h in enumerate(cr.DIFF_TAPS, start=1))
    return u - skew * slope / 256.0 + cr.path_offset(coef)


def agree(measured_dbfs, predicted_dbfs, floor_dbfs: float = AGREE_FLOOR_DBFS) -> np.ndarray:
    measured = 10.0 ** (np.asarray(measured_dbfs) / 20.0)
    predicted = 10.0 ** (np.asarray(predicted_dbfs) / 20.0)
    allowance = AGREE_RELATIVE * predicted + 10.0 ** (floor_dbfs / 20.0)
    return np.abs(measured - predicted) <= allowance


def rms_db(values) -> float:
    return float(10.0 * np.log10(max(np.mean(np.abs(np.asarray(values)) ** 2), 1e-300)))


# Stimulus


@dataclass
class Case(NamedChecks):
    spec: Spec
    seed: int
    work: Path
    mismatch: cv.Mismatch = None
    signal: cv.Signal = None
    freq: float | None = None
    prelude_signal: cv.Signal = None
    checks: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    image_dbfs: float = float("nan")
    offset_dbfs: float = float("nan")
    theory: str = "-"
    broken: bool = False
    reported: tuple | None = None
    floor_dbfs: float = AGREE_FLOOR_DBFS
    seconds: float = 0.0

    @property
    def name(self) -> str:
        return self.spec.name

    def path(self, suffix: str) -> Path:
        return self.work / f"{self.spec.name}.{self.seed}.{suffix}"

    @property
    def failed(self) -> list:
        return [label for _, label, passed in self.checks if not passed]


def build_signal(case: Case):
    spec = case.spec
    n_samples = cv.LANES * RECORD_WORDS
    phase = np.random.default_rng(case.seed).uniform(0.0, 2.0 * np.pi)
    if spec.prelude is not None:
        case.prelude_signal = cv.tone(cv.coherent_frequency(spec.prelude[0] + DETUNE, n_samples),
                                      TONE_DBFS, phase)
    if spec.nominal is None:
        # The record after the last commit is one periodic realisation whose
        # bins on k fs/16 are empty, so the FFT of its error shows the offset
        # line for the agreement check
        noise = cv.noise(*NOISE_BAND, NOISE_DBFS, seed=case.seed + 100, period_words=RECORD_WORDS)
        noise.spectrum[noise.bins % (noise.period // cv.LANES) == 0] = 0.0
        case.signal = noise
        return
    if spec.detune:
        case.freq = cv.coherent_frequency(spec.nominal + DETUNE, n_samples)
    else:
        # On the bin nearest the nominal frequency, odd or not
        case.freq = round(spec.nominal * n_samples) / n_samples
    case.signal = cv.tone(case.freq, TONE_DBFS, phase)


def write_stimulus(path: Path, signal: cv.Signal, mismatch: cv.Mismatch, records: int,
                   events: cv.Events | None, seed: int):
    words = records * RECORD_WORDS
    stim = cv.stimulus(signal, words, mismatch, events, seed=seed)
    flags = (FLAG_VALID * stim.valid + FLAG_RX_WINDOW * stim.rx_window
             + FLAG_AGC_STEP * stim.agc_step).astype(np.int16)
    packed = np.concatenate([stim.data.astype(np.int16), flags[:, None]], axis=1)
    packed.astype("<i2").tofile(path)


def write_noise_training(path: Path, mismatch: cv.Mismatch, seed: int):
    """NOISE_RECORDS records, each a noise realisation of its own."""
    path.unlink(missing_ok=True)
    with open(path, "ab") as handle:
        for record in range(NOISE_RECORDS):
            noise = cv.noise(*NOISE_BAND, NOISE_DBFS, seed=seed + NOISE_TRAINING_SEED + record,
                             period_words=RECORD_WORDS)
            stim = cv.stimulus(noise, RECORD_WORDS, mismatch, None, seed=seed + record)
            flags = (FLAG_VALID * stim.valid + FLAG_RX_WINDOW * stim.rx_window
                     + FLAG_AGC_STEP * stim.agc_step).astype(np.int16)
            packed = np.concatenate([stim.data.astype(np.int16), flags[:, None]], axis=1)
            packed.astype("<i2").tofile(handle)


def stepped_mismatch(case: Case) -> cv.Mismatch:
    if case.spec.skew_step is None:
        return case.mismatch
    _, lane, step_ps = case.spec.skew_step
    delta = np.zeros(cv.LANES)
    delta[lane] = step_ps * cv.PS
    return case.mismatch + cv.Mismatch(skew_ts=delta)


# Harness run


@dataclass
class Update:
    index: int
    first: int
    last: int
    commit: int
    reasons: list
    steps: list
    gear: int
    coef: cr.Coefficients


def to_coefficients(values) -> cr.Coefficients:
    values = np.asarray(values, dtype=np.int64)
    if values.size != 3 * cv.LANES:
        raise CaseError(f"{values.size} coefficients, not 48")
    return cr.Coefficients(values[:16].copy(), values[16:32].copy(), values[32:].copy())


@dataclass
class Run:
    start: cr.Coefficients
    updates: list
    first_word: int
    output: np.ndarray
    switch: int | None = None
    snapshot: cr.Coefficients | None = None
    restored_first: int | None = None
    restored_output: np.ndarray | None = None
    restored: list = field(default_factory=list)    # (reasons, steps, gear, coef)


def parse_log(path: Path) -> dict:
    found = {"updates": [], "restored": []}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "update":
                coef = words.index("coef")
                found["updates"].append(Update(
                    int(words[1]), int(words[3]), int(words[5]), int(words[7]),
                    [int(v) for v in words[9:12]], [int(v) for v in words[13:16]],
                    int(words[17]), to_coefficients([int(v) for v in words[coef + 1:]])))
            elif words[0] == "record":
                found["record"] = (int(words[1]), int(words[3]))
            elif words[0] == "switch":
                found["switch"] = int(words[1])
            elif words[0] == "start":
                found["start"] = to_coefficients([int(v) for v in words[3:]])
            elif words[0] == "snapshot":
                found["snapshot"] = to_coefficients([int(v) for v in words[4:]])
            elif words[0] == "restore":
                found["restore"] = (int(words[2]), int(words[4]))
            elif words[0] == "restored":
                found["restored"].append((
                    [int(v) for v in words[3:6]], [int(v) for v in words[7:10]], int(words[11]),
                    to_coefficients([int(v) for v in words[13:]])))
            else:
                raise ValueError(words[0])
        except (ValueError, IndexError) as error:
            raise CaseError(f"unparsed log line: {line[:80]}") from error
    if "record" not in found or "start" not in found:
        raise CaseError("the update log has no record or start line")
    return found


def read_record(path: Path, words: int) -> np.ndarray:
    samples = np.fromfile(path, dtype="<i2").astype(np.int64)
    if samples.size != cv.LANES * words or words != RECORD_WORDS + RECORD_GUARD:
        raise CaseError(f"record {path.name} of {samples.size} samples for {words} words")
    return samples.reshape(-1, cv.LANES)


def case_updates(spec: Spec) -> int:
    return UPDATES + (spec.prelude[1] if spec.prelude is not None else 0)


def run_harness(case: Case, sim: Path, stim: Path, stim2: Path | None, switch_after: int):
    out, out2, log, coef = (case.path(suffix) for suffix in ("out", "out2", "log", "coef"))
    for path in (out, out2, log, coef):
        path.unlink(missing_ok=True)
    total_updates = case_updates(case.spec)
    command = [str(sim), "+test=track", f"+seed={case.seed}", f"+stim={stim}",
               f"+updates={total_updates}", f"+log_windows={LOG_WINDOWS}",
               f"+record={RECORD_WORDS + RECORD_GUARD}", f"+out={out}", f"+log={log}",
               f"+coef_out={coef}", "+verilator+rand+reset+2"]
    if stim2 is not None:
        command += [f"+stim2={stim2}", f"+switch_after={switch_after}"]
    if case.spec.power_cycle:
        command += ["+power_cycle=1", f"+out2={out2}", f"+more_updates={RESTORED_UPDATES}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT_S,
                                check=False)
    except subprocess.TimeoutExpired as error:
        raise CaseError(f"harness timed out after {SIM_TIMEOUT_S} s") from error
    case.path("sim").write_text(result.stdout + result.stderr)
    last = (result.stdout + result.stderr).strip().splitlines()[-1:] or ["no output"]
    if result.returncode != 0 or not last[0].startswith("PASS"):
        raise CaseError(f"harness exit {result.returncode}: {last[0]}")
    found = parse_log(log)
    updates = found["updates"]
    if len(updates) != total_updates:
        raise CaseError(f"the log lists {len(updates)} updates, not {total_updates}")
    committed = to_coefficients(np.loadtxt(coef, dtype=np.int64))
    if committed.as_list() != updates[-1].coef.as_list():
        raise CaseError("the committed set differs from the last update of the log")
    run = Run(found["start"], updates, found["record"][0], read_record(out, found["record"][1]),
              found.get("switch"), found.get("snapshot"))
    if case.spec.power_cycle:
        if "restore" not in found or run.snapshot is None:
            raise CaseError("the log has no snapshot or restore line")
        run.restored_first = found["restore"][0]
        run.restored_output = read_record(out2, found["restore"][1])
        run.restored = found["restored"]
    return run


# Checks


def measure(case: Case, output: np.ndarray, first_word: int, coef: cr.Coefficients):
    """FFT spurs of the record against the theory for the final mismatch."""
    mismatch = stepped_mismatch(case)
    record = output[RECORD_GUARD:] / 4.0
    start = first_word + RECORD_GUARD
    if case.freq is not None:
        amplitude = cv.dbfs_to_amplitude(TONE_DBFS)
        report = sp.measure_tone(record, case.freq)
        images = np.array([spur.level_dbfs for spur in report.images])
        offsets = np.array([spur.level_dbfs for spur in report.offsets])
        image_theory = np.array(sp.image_theory(amplitude, lane_error(mismatch, coef, case.freq)))
        offset_theory = np.array(sp.offset_theory(residual_offset(mismatch, coef)))
        case.check("signal", f"tone at {report.signal_dbfs:.2f} dBFS",
                   abs(report.signal_dbfs - TONE_DBFS) <= 0.1)
        tone_bin = round(case.freq * record.size)
        if tone_bin % (record.size // cv.LANES) == 0:
            # On k fs/16 the images fall on the offset bins, so each bin is
            # predicted as the spectrum of the lane pattern
            return measure_on_grid(case, record, mismatch, coef, amplitude, tone_bin)
        case.notes.append(f"floor {report.floor_dbfs:.1f} dBFS/bin")
    else:
        return measure_noise(case, record, start, mismatch, coef)
    return images, offsets, image_theory, offset_theory


def measure_on_grid(case, record, mismatch, coef, amplitude, tone_bin):
    """Tone on k fs/16: every lane sees a constant code, and the bins i fs/16
    hold the DFT of the sixteen lane values.

    The quantisation error of each lane is then fixed, about -83 dBFS per bin,
    so the prediction takes the converter's codes through the double-precision
    path instead of the lane errors.
    """
    codes = cv.adc_words(case.signal, 3, mismatch).astype(np.float64)
    if np.any(codes != codes[0]):
        raise CaseError("the tone on the fs/16 grid does not repeat every word")
    pattern = cr.correct_double(codes[1:2], coef, pad_before=codes[0], pad_after=codes[2])[0]
    view = sp.spectrum(record)
    step = record.size // cv.LANES
    measured, predicted = [], []
    for i in range(1, cv.LANES // 2 + 1):
        if i * step == sp.fold_bin(tone_bin, record.size):
            continue
        measured.append(view.level(i * step))
        predicted.append(sp.offset_theory(pattern)[i - 1])
    measured, predicted = np.array(measured), np.array(predicted)
    case.notes.append("spurs on the fs/16 grid, image and offset in the same bins")
    case.floor_dbfs = ON_GRID_FLOOR_DBFS
    return measured, measured, predicted, predicted


def lanes_through(noise: cv.Noise, response, n_words: int, start: int) -> np.ndarray:
    """The noise with each lane's complex response applied per bin.

    Lane k of word n is 2 Re sum_b c_b H_k(f_b) e^(j 2 pi b (16 n + k) / P),
    the same trigonometric sum as the converter model's noise.
    """
    words = noise.period_words
    freqs = noise.bins / noise.period
    gains = response(freqs)
    folded = np.mod(noise.bins, words)
    table = np.empty((words, cv.LANES))
    for lane in range(cv.LANES):
        turn = np.exp(2j * np.pi * noise.bins * lane / noise.period)
        shifted = noise.spectrum * gains[:, lane] * turn
        spectrum = (np.bincount(folded, shifted.real, words)
                    + 1j * np.bincount(folded, shifted.imag, words))
        table[:, lane] = 2.0 * words * np.fft.ifft(spectrum).real
    return table[np.mod(np.arange(start, start + n_words), words)]


def measure_noise(case: Case, record, start, mismatch, coef):
    """Band noise: the figures by first-order theory from the committed
    coefficients (spurs.noise_case_spurs), and the agreement of the record
    with that theory, image bands by regression of the error spectrum on the
    ideal one and offsets at the bins i fs/16 of the error spectrum.

    At -6 dBFS about 0.5 % of the codes clip, and a lane with more gain clips
    more, which reads as an image of about -80 dBFS that no lane error
    explains. Samples within the differentiator span of a clip code are
    therefore gated out of the agreement check, from the measured error and
    from the predicted one alike.
    """
    noise = case.signal
    case.floor_dbfs = NOISE_FLOOR_DBFS
    ideal = noise.lanes(RECORD_WORDS, start, None)
    codes = cv.adc_words(noise, RECORD_WORDS + 2, mismatch, start_word=start - 1).astype(np.int64)
    clipped = ((codes == cv.CODE_MIN) | (codes == cv.CODE_MAX)).reshape(-1).astype(np.int64)
    span = np.convolve(clipped, np.ones(2 * cr.DIFF_TAPS.size + 1, dtype=np.int64), mode="same")
    keep = (span == 0).reshape(codes.shape)[1:-1]
    case.notes.append(f"{100 * np.mean(~keep):.1f} % of samples gated")

    predicted = (lanes_through(noise, lambda f: lane_error(mismatch, coef, f), RECORD_WORDS, start)
                 + residual_offset(mismatch, coef)[None, :])
    measured = record - ideal
    images = np.array(sp.noise_image_fft(measured * keep, ideal * keep, noise.bins))
    image_theory = np.array(sp.noise_image_fft(predicted * keep, ideal * keep, noise.bins))
    offsets = np.array([s.level_dbfs for s in sp.measure_offsets(measured * keep).offsets])
    offset_theory = np.array([s.level_dbfs for s in sp.measure_offsets(predicted * keep).offsets])

    judged = sp.noise_case_spurs(noise.bins / noise.period, noise.spectrum,
                                 lambda f: lane_error(mismatch, coef, f),
                                 residual_offset(mismatch, coef))
    case.reported = (float(np.max(judged[0])), float(np.max(judged[1])))
    case.notes.append(f"record by FFT image {np.max(images):.1f} offset {np.max(offsets):.1f}")
    return images, offsets, image_theory, offset_theory


def judge_theory(case: Case, images, offsets, image_theory, offset_theory):
    image_ok = agree(images, image_theory, case.floor_dbfs)
    offset_ok = agree(offsets, offset_theory, case.floor_dbfs)
    case.image_dbfs = float(np.max(images))
    case.offset_dbfs = float(np.max(offsets))
    if case.reported is not None:
        case.image_dbfs, case.offset_dbfs = case.reported
    bad = int(np.sum(~image_ok)) + int(np.sum(~offset_ok))
    case.theory = "yes" if bad == 0 else f"no ({bad})"
    case.notes.append(f"theory image {np.max(image_theory):.1f} offset {np.max(offset_theory):.1f}")
    case.check("theory", "theory", bad == 0)
    for i in np.flatnonzero(~image_ok)[:3]:
        case.notes.append(f"image {i + 1}: {images[i]:.1f} against {image_theory[i]:.1f}")
    for i in np.flatnonzero(~offset_ok)[:3]:
        case.notes.append(f"offset {i + 1}: {offsets[i]:.1f} against {offset_theory[i]:.1f}")


def judge_loops(case: Case, start: cr.Coefficients, updates: list, expected_freezes: dict):
    """Freezes, bit-exact holds and convergence, from the log alone."""
    spec = case.spec
    kinds = ("offset", "gain", "skew")
    previous = start
    held = True
    for update in updates:
        for loop, kind in enumerate(kinds):
            if update.reasons[loop] != 0 and not np.array_equal(getattr(update.coef, kind),
                                                                getattr(previous, kind)):
                held = False
        previous = update.coef
    case.check("hold", "frozen loops hold", held)

    for kind, reason in spec.frozen.items():
        loop = kinds.index(kind)
        every = all(update.reasons[loop] == reason for update in updates)
        case.check(f"{kind}_frozen", f"{kind} frozen ({REASONS[reason]}) in every update", every)
        case.check(f"{kind}_frozen", f"{kind} coefficients bit-exact", np.array_equal(
            getattr(updates[-1].coef, kind), getattr(start, kind)))
    for update_index, reasons in expected_freezes.items():
        seen = updates[update_index - 1].reasons
        if reasons is None:
            case.check("events", f"update {update_index} learned", all(r == 0 for r in seen))
        else:
            case.check("events", f"update {update_index} frozen on clipping",
                       all(r == 4 for r in seen))

    mismatch = stepped_mismatch(case)
    final = updates[-1].coef
    for kind in spec.converge:
        loop = kinds.index(kind)
        learned = sum(update.reasons[loop] == 0 for update in updates)
        if kind == "offset":
            before = rms_db(residual_offset(mismatch, start))
            after = rms_db(residual_offset(mismatch, final))
        elif kind == "gain":
            before = rms_db((1.0 + mismatch.gain) * (1.0 + applied(start)[0]) - 1.0)
            after = rms_db((1.0 + mismatch.gain) * (1.0 + applied(final)[0]) - 1.0)
        else:
            gain = applied(start)[1], applied(final)[1]
            before = rms_db(mismatch.skew_ts - cr.differentiator_gain(case.freq) * gain[0])
            after = rms_db(mismatch.skew_ts - cr.differentiator_gain(case.freq) * gain[1])
        case.notes.append(f"{kind} residual {after - before:+.1f} dB in {learned} learned updates")
        case.check(f"{kind}_convergence", f"{kind} converges",
                   learned > 0 and after - before <= -CONVERGE_DB)


def judge_power_cycle(case: Case, run: Run, spurs):
    """The restored set gives the spurs of the set saved before rst_n, and the
    loops go on from their final gears."""
    final = run.updates[-1].coef
    case.check("power_cycle", "snapshot holds the last commit",
               run.snapshot.as_list() == final.as_list())
    notes, reported = case.notes, case.reported
    case.notes = []
    again = measure(case, run.restored_output, run.restored_first, final)
    case.notes, case.reported = notes, reported
    same = all(np.max(np.abs(np.asarray(a) - np.asarray(b))) <= POWER_CYCLE_TOLERANCE_DB
               for a, b in zip(spurs[:2], again[:2]))
    shift = (run.restored_first - run.first_word) % RECORD_WORDS
    rotated = np.array_equal(np.roll(run.output[RECORD_GUARD:], -shift, axis=0),
                             run.restored_output[RECORD_GUARD:])
    case.notes.append(f"after the restore image {np.max(again[0]):.1f} "
                      f"offset {np.max(again[1]):.1f}")
    case.check("power_cycle", f"spurs after the restore within {POWER_CYCLE_TOLERANCE_DB} dB", same)
    case.check("power_cycle", "the same output words after the restore", rotated)

    late = np.max([update.steps for update in run.updates[-10:]], axis=0)
    case.check("power_cycle", f"{RESTORED_UPDATES} updates after the restore",
               len(run.restored) == RESTORED_UPDATES)
    for index, (reasons, steps, gear, _) in enumerate(run.restored, start=1):
        case.check("power_cycle", f"GEAR {gear:#x} after restored update {index}",
                   gear == FINAL_GEAR)
        for loop, name in enumerate(LOOPS):
            if reasons[loop] == 0 and steps[loop] > RESTORED_STEP_FACTOR * late[loop]:
                case.check("power_cycle", f"{name} step {steps[loop]} after the restore "
                           f"against {late[loop]} in updates 31 to 40", False)
    case.notes.append("steps after the restore " + ", ".join(
        "/".join(str(v) for v in steps) for _, steps, _, _ in run.restored))


def clip_expectations(case: Case, updates: list, file_words: int) -> dict:
    """Updates that must freeze on clipping and that must not, from the bursts.

    Candidates are at most 63 words apart, and every window in the long burst
    holds clip codes, so an accumulation that overlaps it by more than
    (N/4 + 2) * 63 words counts more than N/4 clipped windows. One that meets
    no burst counts none.
    """
    events = clip_events(file_words)
    windows = 1 << LOG_WINDOWS
    expected = {}
    for update in updates:
        covered = 0
        touched = False
        for first, length, _ in events.clip_bursts:
            bases = range(update.first - update.first % file_words, update.last + 1, file_words)
            for base in bases:
                lo = max(update.first, base + first)
                hi = min(update.last, base + first + length - 1)
                if hi >= lo:
                    touched = True
                    if length > SHORT_BURSTS:
                        covered += hi - lo + 1
        if covered > (windows // 4 + 2) * MAX_SPACING:
            expected[update.index] = "clipping"
        elif not touched:
            expected[update.index] = None
    return expected


def run_case(case: Case, sim: Path) -> Case:
    started = time.monotonic()
    spec = case.spec
    try:
        case.mismatch = cv.range_edge_mismatch(case.seed)
        build_signal(case)
        stim = case.path("stim")
        stim2, switch_after = None, 0
        records = 1
        if spec.events == "tdd":
            records = TDD_RECORDS
            write_stimulus(stim, case.signal, case.mismatch, records,
                           tdd_events(records * RECORD_WORDS), case.seed)
        elif spec.events == "clip":
            records = CLIP_RECORDS
            write_stimulus(stim, case.signal, case.mismatch, records,
                           clip_events(records * RECORD_WORDS), case.seed)
        elif spec.nominal is None:
            records = NOISE_RECORDS
            write_noise_training(stim, case.mismatch, case.seed)
        else:
            write_stimulus(stim, case.signal, case.mismatch, 1, None, case.seed)
        if spec.events or spec.nominal is None:
            # The record is taken on the clean stimulus after the last commit
            stim2, switch_after = case.path("clean"), UPDATES
            write_stimulus(stim2, case.signal, case.mismatch, 1, None, case.seed)
        elif spec.skew_step is not None:
            stim2, switch_after = case.path("step"), spec.skew_step[0]
            write_stimulus(stim2, case.signal, stepped_mismatch(case), 1, None, case.seed)
        elif spec.prelude is not None:
            # The prelude tone first, then the case's own after its updates
            write_stimulus(stim, case.prelude_signal, case.mismatch, 1, None, case.seed)
            stim2, switch_after = case.path("tone"), spec.prelude[1]
            write_stimulus(stim2, case.signal, case.mismatch, 1, None, case.seed)

        run = run_harness(case, sim, stim, stim2, switch_after)
        start, updates = run.start, run.updates
        if stim2 is not None and (run.switch is None or run.switch > run.first_word):
            raise CaseError("the record does not come from the switched stimulus")
        final = updates[-1].coef
        spurs = measure(case, run.output, run.first_word, final)
        judge_theory(case, *spurs)
        if spec.power_cycle:
            judge_power_cycle(case, run, spurs)
        expected = clip_expectations(case, updates, records * RECORD_WORDS) \
            if spec.events == "clip" else {}
        if spec.events == "clip":
            frozen = sum(1 for value in expected.values() if value)
            case.notes.append(f"{frozen} updates must freeze on clipping, "
                              f"{sum(1 for v in expected.values() if v is None)} must learn")
            case.check("events", "clip bursts reach an accumulation", frozen > 0)
        if spec.events == "tdd":
            case.check("events", "every loop learns in every update",
                       all(r == 0 for update in updates for r in update.reasons))
        judge_loops(case, start, updates, expected)
        if spec.targets:
            case.check("image", f"image target {IMAGE_TARGET_DBFS:.0f} dBFS",
                       case.image_dbfs <= IMAGE_TARGET_DBFS)
            case.check("offset", f"offset target {OFFSET_TARGET_DBFS:.0f} dBFS",
                       case.offset_dbfs <= OFFSET_TARGET_DBFS)
        reasons = [sum(update.reasons[loop] == 0 for update in updates) for loop in range(3)]
        case.notes.append("learned " + "/".join(str(r) for r in reasons))
    except CaseError as error:
        case.broken = True
        case.check("run", str(error), False)
    except Exception as error:  # a crash of the script is a failure of the case
        case.broken = True
        case.check("run", f"{type(error).__name__}: {error}", False)
    case.seconds = time.monotonic() - started
    return case


def compare_references(cases: list):
    by_key = {(case.name, case.seed): case for case in cases}
    for case in cases:
        if not case.spec.reference:
            continue
        reference = by_key.get((case.spec.reference, case.seed))
        if reference is None or np.isnan(reference.image_dbfs):
            case.broken = True
            case.check("run", f"reference {case.spec.reference} not measured", False)
            continue
        worse_image = case.image_dbfs - reference.image_dbfs
        worse_offset = case.offset_dbfs - reference.offset_dbfs
        case.notes.append(f"against {reference.name}: image {worse_image:+.1f} dB, "
                          f"offset {worse_offset:+.1f} dB")
        case.check("image_reference",
                   f"image within {EVENT_TOLERANCE_DB:.0f} dB of {reference.name}",
                   worse_image <= EVENT_TOLERANCE_DB)
        case.check("offset_reference",
                   f"offset within {EVENT_TOLERANCE_DB:.0f} dB of {reference.name}",
                   worse_offset <= EVENT_TOLERANCE_DB)


def verdict(case: Case, known: dict) -> tuple:
    return judge(case.failed_names, case.made, known.get(case.name))


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", type=Path, required=True, help="Verilator harness binary")
    parser.add_argument("--work", type=Path, required=True, help="folder for stimulus and records")
    parser.add_argument("--cases", nargs="*", help="case names, all when not given")
    parser.add_argument("--seeds", nargs="*", type=int, default=[7],
                        help="range-edge mismatch seeds")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--known", type=Path,
                        help="known-issues list; its 'sweep <case> <check>...' lines excuse "
                             "the checks they name")
    args = parser.parse_args()

    names = args.cases or [spec.name for spec in SPECS]
    unknown = [name for name in names if name not in SPEC_BY_NAME]
    if unknown:
        parser.error(f"no such case: {' '.join(unknown)}")
    if not args.sim.is_file():
        print(f"FAIL harness {args.sim} not found")
        return 1
    args.work.mkdir(parents=True, exist_ok=True)
    work = args.work.resolve()
    sim = args.sim.resolve()
    try:
        known = read_known_checks(args.known, "sweep", LISTABLE) if args.known else {}
    except KnownError as error:
        print(f"FAIL known issues: {error}")
        return 1
    strangers = sorted(set(known) - set(SPEC_BY_NAME))
    if strangers:
        print(f"FAIL known issues: no sweep case {' '.join(strangers)}")
        return 1

    cases = [Case(SPEC_BY_NAME[name], seed, work) for seed in args.seeds for name in names]
    print(f"{len(cases)} cases, {UPDATES} updates at W = {LOG_WINDOWS}, "
          f"records of {RECORD_WORDS} words, {args.jobs} jobs", flush=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for case in pool.map(lambda c: run_case(c, sim), cases):
            print(f"done {case.name} seed {case.seed} in {case.seconds:.0f} s", flush=True)
    compare_references(cases)

    rows = []
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    print(f"\n{'case':12s} {'seed':>4s} {'image dBFS':>10s} {'offset dBFS':>11s} "
          f"{'theory':>8s}  verdict")
    for case in cases:
        result, _ = verdict(case, known)
        counts[result] += 1
        row = (f"{case.name:12s} {case.seed:4d} {case.image_dbfs:10.1f} {case.offset_dbfs:11.1f} "
               f"{case.theory:>8s}  {result}")
        rows.append(row)
        print(row)
    print()
    for case in cases:
        result, note = verdict(case, known)
        failed = case.failed
        detail = "; ".join(case.notes)
        if failed:
            detail += " [failed: " + ", ".join(failed) + "]"
        if note:
            detail += f" ({note})"
        print(f"{result} {case.name} seed {case.seed}: {detail}")
    (work / "results.txt").write_text("\n".join(rows) + "\n")
    if counts["XPASS"]:
        print(f"XPASS: {counts['XPASS']} known issue(s) now pass")
    if counts["XFAIL"]:
        print(f"XFAIL: {counts['XFAIL']} known issue(s) still fail, counted in neither total")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
