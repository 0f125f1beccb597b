#!/usr/bin/env python3
"""Spur tests of the correction path with range-edge mismatch and host-computed coefficients."""

from __future__ import annotations

import argparse
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))

import converter as cv  # noqa: E402
import correction as cr  # noqa: E402
import spurs as sp  # noqa: E402
from known import KnownError, NamedChecks, judge, read_known_checks  # noqa: E402

# The path's own share of the spur budget with ideal coefficients, 10 dB
# under the requirement targets of -72 dBFS for images and -85 dBFS for
# offset spurs (Pecos-TIADC design description, Error budget)
IMAGE_TARGET_DBFS = -72.0
OFFSET_TARGET_DBFS = -85.0
PATH_MARGIN_DB = 10.0
IMAGE_LIMIT_DBFS = IMAGE_TARGET_DBFS - PATH_MARGIN_DB
OFFSET_LIMIT_DBFS = OFFSET_TARGET_DBFS - PATH_MARGIN_DB
TONE_DBFS = -1.0
TONE_FREQS = (0.02, 0.05, 0.10, 0.13, 0.25 * 1.006, 0.31, 0.40)
NOISE_DBFS = -6.0
NOISE_BAND = (0.05, 0.40)
UNCORRECTED_FREQ = 0.31

# Every lane at the range edge with lane mean zero, in the skew patterns that
# hit the differentiator hardest. Skew and gain share the first sign pattern
# and the offset takes the second: (name, tone, skew and gain, offset).
ALTERNATE = np.tile([1.0, -1.0], cv.LANES // 2)
PAIRS = np.tile([1.0, 1.0, -1.0, -1.0], cv.LANES // 4)
EDGE_CASES = (("alternate", 0.38, ALTERNATE, PAIRS),
              ("pairs", 0.40, PAIRS, ALTERNATE),
              ("alternate", 0.40, ALTERNATE, PAIRS))
EDGE_OFFSET_LSB = 32.0
EDGE_GAIN = 0.03
EDGE_SKEW_PS = 1.0

# A period-4 lane pattern with offsets of +-31 LSB and host-loaded ideal
# coefficients. The truncated gain rows lose a lane offset that follows the
# lane's Booth digits, and the rounding of dr one that follows its skew, so
# the pattern puts both on the fs/4 offset spur. The values are the worst of
# a random search over such patterns with the bit-exact equations.
PERIOD4_TONE = 0.25 * 1.006
PERIOD4_GAIN = np.array([-0.00543, 0.01635, 0.00446, -0.01538])
PERIOD4_SKEW_PS = np.array([1.0, -1.0, 1.0, -1.0])
PERIOD4_OFFSET_LSB = np.array([31.0, 31.0, -31.0, -31.0])

# A spur agrees with its prediction when the magnitudes differ by less than
# 10 % of the prediction plus a -106 dBFS component.  The absolute term covers
# the internal rounding, which puts signal-correlated error of about -114 dBFS
# into the spur bins, so it matters only for spurs near -100 dBFS and below.
AGREE_RELATIVE = 0.10
AGREE_FLOOR_DBFS = -106.0
SIGNAL_TOLERANCE_DB = 0.05
KEEP_OFF_RELATIVE = 0.005
FIT_TAPS = 12
SIM_TIMEOUT_S = 300

# Checks a known-issues line can name. The equations, theory and detection
# checks and the run itself are never excused, because a failure there means
# the RTL or the oracle is wrong rather than short of a limit.
LISTABLE = {"image", "offset", "signal"}


class CaseError(Exception):
    pass


@dataclass
class Case(NamedChecks):
    name: str
    kind: str                      # tone, noise or uncorrected
    signal: cv.Signal
    freq_fs: float = 0.0
    mismatch: cv.Mismatch | None = None   # the seed's range-edge mismatch when None
    label: str = ""
    checks: list = field(default_factory=list)
    figures: list = field(default_factory=list)

    def figure(self, text: str):
        self.figures.append(text)

    @property
    def passed(self) -> bool:
        return bool(self.checks) and all(passed for _, _, passed in self.checks)


# Devices


class Simulator:
    def __init__(self, binary: Path, work: Path):
        self.binary = binary
        self.work = work

    def run(self, name: str, words: np.ndarray, coefficients: cr.Coefficients) -> np.ndarray:
        if not self.binary.is_file():
            raise CaseError(f"simulator {self.binary} not found")
        coef_path = self.work / f"{name}.coef"
        stim_path = self.work / f"{name}.stim"
        out_path = self.work / f"{name}.out"
        log_path = self.work / f"{name}.log"
        coef_path.write_text("\n".join(str(v) for v in coefficients.as_list()) + "\n")
        words.astype("<i2").tofile(stim_path)
        out_path.unlink(missing_ok=True)
        command = [str(self.binary), "+test=stream", "+seed=1", f"+coef={coef_path}",
                   f"+stim={stim_path}", f"+out={out_path}", "+verilator+rand+reset+2"]
        try:
            result = subprocess.run(command, capture_output=True, text=True,
                                    timeout=SIM_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired as error:
            raise CaseError(f"simulator timed out after {SIM_TIMEOUT_S} s") from error
        log_path.write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            last = (result.stdout + result.stderr).strip().splitlines()[-1:] or ["no output"]
            raise CaseError(f"simulator exit {result.returncode}: {last[0]}")
        if not out_path.is_file():
            raise CaseError("simulator wrote no output file")
        out = np.fromfile(out_path, dtype="<i2")
        if out.size != words.size:
            raise CaseError(f"simulator returned {out.size // cv.LANES} words for {words.shape[0]}")
        return out.reshape(-1, cv.LANES).astype(np.int64)


class Model:
    """The bit-exact equations standing in for the RTL."""

    def run(self, name: str, words: np.ndarray, coefficients: cr.Coefficients) -> np.ndarray:
        return cr.correct_exact(words, coefficients)


# Checks and helpers


def check_frequency(freq_fs: float):
    for k in range(1, cv.LANES // 2 + 1):
        centre = k / cv.LANES
        if abs(freq_fs - centre) <= KEEP_OFF_RELATIVE * centre:
            raise ValueError(f"tone {freq_fs:.5f} fs is within 0.5 % of {k} fs/16")


def agree(measured_dbfs, predicted_dbfs) -> np.ndarray:
    measured = 10.0 ** (np.asarray(measured_dbfs) / 20.0)
    predicted = 10.0 ** (np.asarray(predicted_dbfs) / 20.0)
    allowance = AGREE_RELATIVE * predicted + 10.0 ** (AGREE_FLOOR_DBFS / 20.0)
    return np.abs(measured - predicted) <= allowance


def worst(levels) -> tuple:
    index = int(np.argmax(levels))
    return levels[index], index + 1


def exceed_by(levels, limit) -> int:
    return int(np.sum(np.asarray(levels) > limit))


def clip_rows(words: np.ndarray, output: np.ndarray) -> np.ndarray:
    """Output samples touched by a raw clip code within the differentiator span, or saturated."""
    flat = words.reshape(-1)
    clipped = ((flat == cv.CODE_MIN) | (flat == cv.CODE_MAX)).astype(np.int64)
    span = np.convolve(clipped, np.ones(2 * cr.DIFF_TAPS.size + 1, dtype=np.int64), mode="same")
    touched = (span > 0).reshape(words.shape)[1:-1]
    saturated = (output == cr.OUT_MIN) | (output == cr.OUT_MAX)
    return touched | saturated


# Cases


def run_device(case: Case, device, mismatch: cv.Mismatch, coefficients: cr.Coefficients,
               n_words: int):
    """Stimulus through the device, with the count of samples off the equations."""
    # One guard word on each side gives every kept word its true neighbours.
    words = cv.adc_words(case.signal, n_words + 2, mismatch, start_word=-1)
    output = device.run(case.name, words, coefficients)
    expected = cr.correct_exact(words[1:-1], coefficients, pad_before=words[0], pad_after=words[-1])
    corrected = output[1:-1]
    return words, corrected, int(np.sum(corrected != expected))


def run_tone(case: Case, device, mismatch: cv.Mismatch, coefficients: cr.Coefficients,
             n_words: int):
    _, corrected, mismatches = run_device(case, device, mismatch, coefficients, n_words)

    report = sp.measure_tone(corrected / 4.0, case.freq_fs)
    amplitude = cv.dbfs_to_amplitude(TONE_DBFS)
    offset, gain, skew = cr.residual(mismatch, coefficients, case.freq_fs)
    image_theory = sp.image_theory(amplitude, sp.image_error(gain, skew, case.freq_fs))
    offset_theory = sp.offset_theory(offset)
    images = [spur.level_dbfs for spur in report.images]
    offsets = [spur.level_dbfs for spur in report.offsets]

    # Double-precision equations on the unrounded converter output
    unrounded = cv.adc_words(case.signal, n_words + 2, mismatch, quantize=False, start_word=-1)
    double = cr.correct_double(unrounded[1:-1], coefficients, pad_before=unrounded[0],
                               pad_after=unrounded[-1])
    double_report = sp.measure_tone(double, case.freq_fs)

    image_level, image_index = worst(images)
    offset_level, offset_index = worst(offsets)
    case.figure(f"image {image_level:7.1f} dBFS (i={image_index:2d}, bin "
                f"{report.images[image_index - 1].bin}) theory {max(image_theory):7.1f} "
                f"double {double_report.worst_image.level_dbfs:7.1f}")
    case.figure(f"offset {offset_level:7.1f} dBFS (i={offset_index}) theory {max(offset_theory):7.1f}")
    case.figure(f"floor {report.floor_dbfs:6.1f} dBFS/bin, signal {report.signal_dbfs:6.2f} dBFS, "
                f"{mismatches} samples off the equations")

    image_agree = agree(images, image_theory)
    offset_agree = agree(offsets, offset_theory)
    case.check("equations", "equations", mismatches == 0)
    case.check("signal", "signal", abs(report.signal_dbfs - TONE_DBFS) <= SIGNAL_TOLERANCE_DB)
    case.check("theory", f"theory images {int(np.sum(~image_agree))}/15", np.all(image_agree))
    case.check("theory", f"theory offsets {int(np.sum(~offset_agree))}/8", np.all(offset_agree))
    if case.kind == "uncorrected":
        # The limits must catch a stream that was not corrected at all.
        case.check("detection", "image limit detects", image_level > IMAGE_LIMIT_DBFS)
        case.check("detection", "offset limit detects", offset_level > OFFSET_LIMIT_DBFS)
    else:
        case.check("image", f"image limit {exceed_by(images, IMAGE_LIMIT_DBFS)}/15",
                   image_level <= IMAGE_LIMIT_DBFS)
        case.check("offset", f"offset limit {exceed_by(offsets, OFFSET_LIMIT_DBFS)}/8",
                   offset_level <= OFFSET_LIMIT_DBFS)


def run_noise(case: Case, device, mismatch: cv.Mismatch, coefficients: cr.Coefficients,
              n_words: int):
    words, corrected, mismatches = run_device(case, device, mismatch, coefficients, n_words)
    ideal = cv.ideal_words(case.signal, n_words)
    noise = case.signal
    freqs = noise.bins / noise.period

    # Prediction from the known mismatch and the loaded coefficients
    offset, _, _ = cr.residual(mismatch, coefficients, freqs[:1])
    image_theory = sp.noise_image_theory(
        freqs, noise.spectrum, lambda f: cr.lane_response(mismatch, coefficients, f) - 1.0)
    offset_theory = sp.offset_theory(offset)

    # Residual fitted to the output, away from clipping, then the same theory
    keep = ~clip_rows(words, corrected)
    fit_offsets, firs = sp.fit_lanes(corrected / 4.0, ideal, keep, FIT_TAPS)
    images = sp.noise_image_theory(freqs, noise.spectrum,
                                   lambda f: sp.fir_response(firs, f) - 1.0)
    offsets = sp.offset_theory(fit_offsets)

    # FFT view, of the whole output and with the clipped samples gated out
    error = corrected / 4.0 - ideal
    fft_images = sp.noise_image_fft(error, ideal, noise.bins)
    gated_images = sp.noise_image_fft(error * keep, ideal * keep, noise.bins)

    image_level, image_index = worst(images)
    offset_level, offset_index = worst(offsets)
    clip_share = np.mean((words == cv.CODE_MIN) | (words == cv.CODE_MAX))
    case.figure(f"image {image_level:7.1f} dBFS (i={image_index:2d}, band power, residual fit) "
                f"theory {max(image_theory):7.1f}, FFT view {max(fft_images):7.1f} "
                f"with clipping and {max(gated_images):7.1f} gated")
    case.figure(f"offset {offset_level:7.1f} dBFS (i={offset_index}, residual fit) "
                f"theory {max(offset_theory):7.1f}")
    case.figure(f"{100 * clip_share:.2f} % clip codes, {100 * np.mean(~keep):.1f} % samples "
                f"left out of the fit, {mismatches} samples off the equations")

    image_agree = agree(images, image_theory)
    offset_agree = agree(offsets, offset_theory)
    case.check("equations", "equations", mismatches == 0)
    case.check("theory", f"theory images {int(np.sum(~image_agree))}/15", np.all(image_agree))
    case.check("theory", f"theory offsets {int(np.sum(~offset_agree))}/8", np.all(offset_agree))
    case.check("image", f"image limit {exceed_by(images, IMAGE_LIMIT_DBFS)}/15",
               image_level <= IMAGE_LIMIT_DBFS)
    case.check("offset", f"offset limit {exceed_by(offsets, OFFSET_LIMIT_DBFS)}/8",
               offset_level <= OFFSET_LIMIT_DBFS)


def signs(pattern) -> str:
    return "".join("+" if value > 0 else "-" for value in pattern[:4]) + "..."


def build_cases(n_words: int, seed: int) -> list:
    n_samples = cv.LANES * n_words
    rng = np.random.default_rng(seed)
    cases = []
    for nominal in TONE_FREQS:
        freq = cv.coherent_frequency(nominal, n_samples)
        check_frequency(freq)
        cases.append(Case(f"tone_{freq:.5f}", "tone", cv.tone(freq, TONE_DBFS, rng.uniform(0, 2 * np.pi)),
                          freq))
    cases.append(Case("noise", "noise",
                      cv.noise(*NOISE_BAND, NOISE_DBFS, seed=seed + 100, period_words=n_words)))
    freq = cv.coherent_frequency(UNCORRECTED_FREQ, n_samples)
    cases.append(Case(f"uncorrected_{freq:.5f}", "uncorrected",
                      cv.tone(freq, TONE_DBFS, rng.uniform(0, 2 * np.pi)), freq))
    for name, nominal, skew_gain, offset in EDGE_CASES:
        freq = cv.coherent_frequency(nominal, n_samples)
        check_frequency(freq)
        mismatch = cv.Mismatch(offset_lsb=EDGE_OFFSET_LSB * offset, gain=EDGE_GAIN * skew_gain,
                               skew_ts=EDGE_SKEW_PS * cv.PS * skew_gain)
        label = f"edge skew and gain {signs(skew_gain)}, offset {signs(offset)}"
        cases.append(Case(f"edge_{name}_{nominal:.2f}", "tone",
                          cv.tone(freq, TONE_DBFS, rng.uniform(0, 2 * np.pi)), freq,
                          mismatch, label))
    freq = cv.coherent_frequency(PERIOD4_TONE, n_samples)
    check_frequency(freq)
    repeat = cv.LANES // 4
    mismatch = cv.Mismatch(offset_lsb=np.tile(PERIOD4_OFFSET_LSB, repeat),
                           gain=np.tile(PERIOD4_GAIN, repeat),
                           skew_ts=np.tile(PERIOD4_SKEW_PS, repeat) * cv.PS)
    cases.append(Case("period4_offsets", "tone", cv.tone(freq, TONE_DBFS, rng.uniform(0, 2 * np.pi)),
                      freq, mismatch, "period-4 gains and skews, offsets +-31 LSB"))
    return cases


def describe(case: Case) -> str:
    if case.kind == "noise":
        title = f"noise {NOISE_BAND[0]:.2f}-{NOISE_BAND[1]:.2f} fs {NOISE_DBFS:.0f} dBFS"
    elif case.kind == "uncorrected":
        title = f"tone {case.freq_fs:.5f} fs uncorrected"
    else:
        title = f"tone {case.freq_fs:.5f} fs {TONE_DBFS:.0f} dBFS"
    if case.label:
        title += f", {case.label}"
    failed = [label for _, label, passed in case.checks if not passed]
    verdict = "PASS" if case.passed else "FAIL"
    detail = f" [failed: {', '.join(failed)}]" if failed else ""
    return f"{verdict} {title}: " + "; ".join(case.figures) + detail


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", type=Path, help="Verilator harness binary")
    parser.add_argument("--work", type=Path, required=True, help="folder for stimulus and output")
    parser.add_argument("--model", action="store_true",
                        help="run the bit-exact equations instead of the RTL")
    parser.add_argument("--words", type=int, default=8192)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--known", type=Path,
                        help="known-issues list; its 'oracle <case> <check>...' lines excuse "
                             "the checks they name")
    args = parser.parse_args()

    if args.words < 64 or args.words & (args.words - 1):
        parser.error("--words must be a power of two of at least 64")
    if args.model == (args.sim is not None):
        parser.error("give exactly one of --sim and --model")
    args.work.mkdir(parents=True, exist_ok=True)
    device = Model() if args.model else Simulator(args.sim.resolve(), args.work.resolve())

    mismatch = cv.range_edge_mismatch(args.seed)
    coefficients = cr.coefficients_for(mismatch)
    device_name = "bit-exact model" if args.model else str(args.sim)
    print(f"device {device_name}, {args.words} words per case, range-edge mismatch seed {args.seed}")
    print("coefficients " + " ".join(str(v) for v in coefficients.as_list()))

    try:
        known = read_known_checks(args.known, "oracle", LISTABLE) if args.known else {}
    except KnownError as error:
        print(f"FAIL known issues: {error}")
        return 1
    cases = build_cases(args.words, args.seed)
    strangers = sorted(set(known) - {case.name for case in cases})
    if strangers:
        print(f"FAIL known issues: no oracle case {' '.join(strangers)} at {args.words} words")
        return 1

    lines = []
    passed = failed = expected = 0
    for case in cases:
        start = time.monotonic()
        lanes = mismatch if case.mismatch is None else case.mismatch
        if case.kind == "uncorrected":
            loaded = cr.Coefficients.zero()
        elif case.mismatch is None:
            loaded = coefficients
        else:
            loaded = cr.coefficients_for(case.mismatch)
        try:
            if case.kind == "noise":
                run_noise(case, device, lanes, loaded, args.words)
            else:
                run_tone(case, device, lanes, loaded, args.words)
            line = describe(case) + f" ({time.monotonic() - start:.1f} s)"
        except CaseError as error:
            case.check("run", "run", False)
            line = f"FAIL {case.name}: {error}"

        # A listed failure is reported but counted in neither total
        verdict, note = judge(case.failed_names, case.made, known.get(case.name))
        line = f"{verdict} {line.split(' ', 1)[1]}" + (f"  ({note})" if note else "")
        passed += verdict in ("PASS", "XPASS")
        failed += verdict == "FAIL"
        expected += verdict == "XFAIL"
        lines.append(line)
        print(line, flush=True)

    (args.work / "results.txt").write_text("\n".join(lines) + "\n")
    if expected:
        print(f"XFAIL: {expected} known issue(s) still fail, counted in neither total")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
