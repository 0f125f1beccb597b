#!/usr/bin/env python3
"""Error budget of the correction path: its integer equations, their shares and a spur check."""

from __future__ import annotations

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import converter as cv  # noqa: E402
import correction as cr  # noqa: E402
import spurs as sp  # noqa: E402

# Formats of the correction path
GAIN_DROP = 2             # ga = g >>> 2, LSB 2^-14
GAIN_DIGITS = 5
GAIN_CUT = 8              # product columns below 2^-6 LSB are dropped
S_FRAC = 14 - GAIN_CUT    # s LSB 2^-6 LSB
GAIN_CONSTANT = 3
U_FRAC = 4                # u LSB 1/16 LSB
U_BITS = 17
R_SHIFT = 7               # r = u >>> 7, LSB 8 LSB
R_BITS = 10
R_LSB = 2.0 ** (R_SHIFT - U_FRAC)
DIFF_CUT = 7              # differentiator rows floored to 2^7, 4 LSB/Ts
DERIV_SHIFT = 1           # dr = d >>> 1, LSB 8 LSB/Ts
DERIV_BITS = 12
DERIV_LSB = 8.0
SKEW_DROP = 2             # ta = t >>> 2, LSB 2^-16 Ts
SKEW_DIGITS = 5
SKEW_CUT = 5              # product columns below 2^-8 LSB are dropped
A_FRAC = 13 - SKEW_CUT    # a LSB 2^-8 LSB
SKEW_CONSTANT = 33
GAIN_ROWS_BITS = 14
SKEW_ROWS_BITS = 16

# Differentiator taps h1..h8 and their canonical signed digits (tap, sign, shift)
TAPS = np.array([257, -116, 64, -36, 20, -10, 4, -1], dtype=np.int64)
DIGITS = ((1, 1, 8), (1, 1, 0), (2, -1, 7), (2, 1, 4), (2, -1, 2), (3, 1, 6), (4, -1, 5),
          (4, -1, 2), (5, 1, 4), (5, 1, 2), (6, -1, 3), (6, -1, 1), (7, 1, 2), (8, -1, 0))
DIFF_CONSTANT = sum(1 << max(0, shift - DIFF_CUT) for _, _, shift in DIGITS) \
    + (1 << (DERIV_SHIFT - 1))

# Requirement targets and the path's own share of them
IMAGE_TARGET_DBFS = -72.0
OFFSET_TARGET_DBFS = -85.0
MARGIN_DB = 10.0
TONE_DBFS = -1.0
TONE_FREQS = (0.02, 0.05, 0.10, 0.13, 0.25 * 1.006, 0.31, 0.40)
NOISE_DBFS = -6.0
NOISE_BAND = (0.05, 0.40)
BAND = (0.02, 0.40)
QUANT_NOISE_LSB = 1.0 / np.sqrt(12.0)


def band_freqs(points: int = 4001) -> np.ndarray:
    return np.linspace(*BAND, points)


def tap_gain(freq_fs, taps=TAPS) -> np.ndarray:
    """|D(w)| / (256 w) at freq_fs."""
    omega = 2.0 * np.pi * np.asarray(freq_fs, dtype=np.float64)
    lags = np.arange(1, len(taps) + 1)
    response = 2.0 * np.sin(np.multiply.outer(omega, lags)) @ np.asarray(taps, dtype=np.float64)
    return response / (256.0 * omega)


def minimax_k(freqs=None) -> float:
    """K that makes the largest w |G(w) / K - 1| over the band as small as it can be.

    With c = 1 / K the overshoot max w (G c - 1) rises with c and the
    undershoot max w (1 - G c) falls, since G > 0 over the band, so the
    optimum is where they meet and a bisection on c finds it.
    """
    freqs = band_freqs() if freqs is None else np.asarray(freqs, dtype=np.float64)
    omega = 2.0 * np.pi * freqs
    gain = tap_gain(freqs)
    low, high = 1.0 / np.max(gain), 1.0 / np.min(gain)
    for _ in range(100):
        scale = 0.5 * (low + high)
        over = np.max(omega * (gain * scale - 1.0))
        under = np.max(omega * (1.0 - gain * scale))
        if over > under:
            high = scale
        else:
            low = scale
    return float(2.0 / (low + high))


K_DIFF = minimax_k()


def field_bits(value, bits: int) -> bool:
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return bool(np.all((np.asarray(value) >= low) & (np.asarray(value) <= high)))


def booth_digits(value: np.ndarray, digits: int) -> np.ndarray:
    """Radix-4 digits b_i = v[2i-1] + v[2i] - 2 v[2i+1] of a 2*digits-bit value, last axis i."""
    value = np.asarray(value, dtype=np.int64)
    bits = [(value >> position) & 1 for position in range(2 * digits)]
    result = []
    for i in range(digits):
        below = bits[2 * i - 1] if i > 0 else np.zeros_like(value)
        result.append(below + bits[2 * i] - 2 * bits[2 * i + 1])
    return np.stack(result, axis=-1)


def truncated_product(multiplicand: np.ndarray, digits: np.ndarray, cut: int) -> np.ndarray:
    """Sum of the Booth rows floored to 2^cut, as the adder tree forms it.

    A negative digit's row is its one's complement, b * m - 1. Rows that lie
    wholly at or above the cut keep their +1 and are exact.
    """
    total = np.zeros(np.broadcast_shapes(multiplicand.shape, digits.shape[:-1]), dtype=np.int64)
    for i in range(digits.shape[-1]):
        digit = digits[..., i]
        if 2 * i >= cut:
            total += (digit * multiplicand) << (2 * i - cut)
        else:
            row = digit * multiplicand - (digit < 0)
            total += (row << (2 * i)) >> cut
    return total


@dataclass
class Intermediates:
    """Intermediate values of one block, kept for the width checks."""

    p: np.ndarray
    z: np.ndarray
    u: np.ndarray
    r: np.ndarray
    d: np.ndarray
    dr: np.ndarray
    q: np.ndarray
    a: np.ndarray
    y: np.ndarray


def correct_exact(x: np.ndarray, coefficients: cr.Coefficients, valid=None, pad_before=None,
                  pad_after=None, keep: bool = False):
    """Bit-exact output words, int64 (n_words, 16) in 1/4 LSB, with the same framing as
    correction.correct_exact."""
    x = np.asarray(x, dtype=np.int64)
    n_words = x.shape[0]
    valid = np.ones(n_words, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
    edge = np.zeros((1, cv.LANES), dtype=np.int64)
    before = edge if pad_before is None else np.asarray(pad_before, dtype=np.int64).reshape(1, -1)
    after = edge if pad_after is None else np.asarray(pad_after, dtype=np.int64).reshape(1, -1)
    words = np.concatenate([before, np.where(valid[:, None], x, 0), after])

    # Gain and offset, LSB 2^-6 LSB, then u at 1/16 LSB
    ga = coefficients.gain >> GAIN_DROP
    gain_rows = truncated_product(words, booth_digits(ga, GAIN_DIGITS)[None, :, :], GAIN_CUT)
    z = ((words << S_FRAC) + gain_rows - (coefficients.offset[None, :] << (S_FRAC - 6))
         + GAIN_CONSTANT)
    u = z >> (S_FRAC - U_FRAC)

    # Differentiator over the flat stream, rows floored to 2^7
    r = (u >> R_SHIFT).reshape(-1)
    centre = np.arange(cv.LANES, r.size - cv.LANES)
    d = np.full(centre.size, DIFF_CONSTANT, dtype=np.int64)
    for tap, sign, shift in DIGITS:
        late, early = r[centre + tap], r[centre - tap]
        added, subtracted = (late, early) if sign > 0 else (early, late)
        d += ((added << shift) >> DIFF_CUT) + (((-subtracted - 1) << shift) >> DIFF_CUT)
    d = d.reshape(n_words, cv.LANES)
    dr = d >> DERIV_SHIFT

    # Skew product with negated digits, LSB 2^-8 LSB, and output rounding
    ta = coefficients.skew >> SKEW_DROP
    skew_rows = truncated_product(dr, -booth_digits(ta, SKEW_DIGITS)[None, :, :], SKEW_CUT)
    a = (u[1:-1] << (A_FRAC - U_FRAC)) + skew_rows + SKEW_CONSTANT
    y = np.where(valid[:, None], np.clip(a >> (A_FRAC - 2), cr.OUT_MIN, cr.OUT_MAX), 0)
    if keep:
        return y, Intermediates(gain_rows, z, u, r, d, dr, skew_rows, a, y)
    return y


def correct_double(x: np.ndarray, coefficients: cr.Coefficients, pad_before,
                   pad_after) -> np.ndarray:
    """The equations on the applied grids without internal rounding, in input LSB."""
    x = np.asarray(x, dtype=np.float64)
    words = np.concatenate([np.asarray(pad_before, dtype=np.float64).reshape(1, -1), x,
                            np.asarray(pad_after, dtype=np.float64).reshape(1, -1)])
    gain = (coefficients.gain >> GAIN_DROP) * 2.0 ** -14
    skew = (coefficients.skew >> SKEW_DROP) * 2.0 ** -16
    u = words * (1.0 + gain)[None, :] - coefficients.offset * cr.OFFSET_LSB
    stream = u.reshape(-1)
    centre = np.arange(cv.LANES, stream.size - cv.LANES)
    d = np.zeros(centre.size)
    for j, h in enumerate(TAPS, start=1):
        d += h * (stream[centre + j] - stream[centre - j])
    return u[1:-1] - skew[None, :] * d.reshape(-1, cv.LANES) / 256.0


def coefficients_for(mismatch: cv.Mismatch) -> cr.Coefficients:
    return cr.coefficients_for(mismatch, K_DIFF)


# Budget


def pattern_factors(trials: int = 4000, seed: int = 5):
    """99.9th percentile of max_k |E[k]| / 16 for range-edge patterns of extreme 1 and for
    independent uniform lane errors of width 1."""
    edge = np.array([cv.range_edge_mismatch(seed + trial).skew_ts / cv.PS
                     for trial in range(trials)])
    uniform = np.random.default_rng(seed).uniform(0.0, 1.0, (trials * 10, cv.LANES))
    return percentile_factor(edge), percentile_factor(uniform)


def percentile_factor(lane_values: np.ndarray) -> float:
    worst = np.max(np.abs(np.fft.fft(lane_values, axis=1)[:, 1:]), axis=1) / cv.LANES
    return float(np.percentile(worst, 99.9))


def flatness():
    """Ripple of |D(w)| / (256 w K) and the largest w |delta| over the band."""
    freqs = band_freqs()
    delta = tap_gain(freqs) / K_DIFF - 1.0
    return float(np.max(np.abs(delta))), float(np.max(2.0 * np.pi * freqs * np.abs(delta)))


def truncation_bias(applied: np.ndarray, digits: int, cut: int) -> np.ndarray:
    """Expected loss of the dropped columns per lane, in units of the kept LSB.

    A row whose digit is non-zero loses (2^k - 1) / 2^(k+1) on average when its
    k dropped bits are uniform, and a zero row loses nothing, so the loss
    follows the lane's digits.
    """
    booth = booth_digits(applied, digits)
    loss = np.zeros(applied.shape)
    for i in range(digits):
        dropped = cut - 2 * i
        if dropped > 0:
            loss += (booth[..., i] != 0) * (2.0 ** dropped - 1.0) / 2.0 ** (dropped + 1)
    return loss


def budget_rows(trials: int = 4000):
    """(point, target, share, derivation): amplitude relative to the tone for images, sine
    amplitude in LSB for offsets, rms in LSB at the output for noise."""
    edge, uniform = pattern_factors(trials)
    ripple, weighted = flatness()
    skew_ts = 1.0 * cv.PS
    w_top = 2.0 * np.pi * BAND[1]
    rng = np.random.default_rng(11)

    # Lane-dependent truncation loss for coefficients spread over the correction range
    gains = np.rint(rng.uniform(-0.03, 0.03, (trials, cv.LANES)) / 2.0 ** -14).astype(np.int64)
    skews = np.rint(rng.uniform(-1.0, 1.0, (trials, cv.LANES)) * skew_ts / K_DIFF
                    / 2.0 ** -16).astype(np.int64)
    gain_loss = percentile_factor(truncation_bias(gains, GAIN_DIGITS, GAIN_CUT)) * 2.0 ** -S_FRAC
    skew_loss = percentile_factor(truncation_bias(skews, SKEW_DIGITS, SKEW_CUT)) * 2.0 ** -A_FRAC

    # Derivative rounding: d is whole units of 1/2 dr LSB, so rounding half up adds 1/4
    deriv_bias = DERIV_LSB / 2.0 ** (DERIV_SHIFT + 1)

    # Noise at the lane with 1 ps of skew
    noise_gain = np.sqrt(2.0 * np.sum(TAPS.astype(np.float64) ** 2)) / 256.0
    digit_rows = sum(1 for *_, shift in DIGITS if shift < DIFF_CUT)
    unit = R_LSB * 2.0 ** DIFF_CUT / 256.0
    rows = [
        ("gain grid 2^-14", "image", uniform * 2.0 ** -14, f"{uniform:.3f} x 2^-14"),
        ("skew grid 2^-16 Ts", "image", uniform * 2.0 ** -16 * w_top,
         f"{uniform:.3f} x 2^-16 x 2 pi 0.40"),
        ("differentiator flatness", "image", edge * skew_ts * weighted,
         f"{edge:.3f} x 1 ps x max w|delta| {weighted:.4f} (ripple {100 * ripple:.2f} %)"),
        ("offset grid 2^-6", "offset", 2.0 * uniform * 2.0 ** -6, f"2 x {uniform:.3f} x 2^-6 LSB"),
        ("gain product truncation", "offset", 2.0 * gain_loss,
         f"2 x {gain_loss / 2.0 ** -S_FRAC:.3f} x 2^-{S_FRAC} LSB"),
        ("skew product truncation", "offset", 2.0 * skew_loss,
         f"2 x {skew_loss / 2.0 ** -A_FRAC:.3f} x 2^-{A_FRAC} LSB"),
        ("derivative rounding bias", "offset", 2.0 * edge * skew_ts * deriv_bias,
         f"2 x {edge:.3f} x 1 ps x {deriv_bias:.0f} LSB/Ts"),
        ("u floor 1/16 LSB", "noise", 2.0 ** -U_FRAC / np.sqrt(12.0), "2^-4 / sqrt 12"),
        ("r floor 8 LSB", "noise", R_LSB / np.sqrt(12.0) * noise_gain * skew_ts,
         f"{R_LSB:.0f} / sqrt 12 x {noise_gain:.3f} x 1 ps"),
        ("differentiator rows", "noise", np.sqrt(digit_rows / 6.0) * unit * skew_ts,
         f"sqrt({digit_rows} x 2 / 12) x {unit:.0f} LSB/Ts x 1 ps"),
        ("dr rounding 8 LSB/Ts", "noise", DERIV_LSB / np.sqrt(12.0) * skew_ts,
         "8 / sqrt 12 x 1 ps"),
        ("gain product truncation", "noise", np.sqrt(3.0 / 12.0) * 2.0 ** -S_FRAC,
         f"sqrt(3 / 12) x 2^-{S_FRAC}"),
        ("skew product truncation", "noise", np.sqrt(2.0 / 12.0) * 2.0 ** -A_FRAC,
         f"sqrt(2 / 12) x 2^-{A_FRAC}"),
        ("output rounding 1/4 LSB", "noise", 0.25 / np.sqrt(12.0), "2^-2 / sqrt 12"),
    ]
    return rows, edge, uniform


def total_level(target: str, rows) -> tuple:
    shares = [share for _, kind, share, _ in rows if kind == target]
    total = float(np.sqrt(np.sum(np.square(shares)))) if target == "noise" else float(sum(shares))
    return total, level_of(target, total)


def level_of(target: str, share: float) -> float:
    if target == "image":
        return 20.0 * np.log10(share) + TONE_DBFS
    if target == "offset":
        return float(sp.power_dbfs(share ** 2 / 2.0))
    return 20.0 * np.log10(share / QUANT_NOISE_LSB)


# Spur check


def run_tone(mismatch, coefficients, freq, n_words, phase):
    signal = cv.tone(freq, TONE_DBFS, phase)
    words = cv.adc_words(signal, n_words + 2, mismatch, start_word=-1)
    y = correct_exact(words[1:-1], coefficients, pad_before=words[0], pad_after=words[-1])
    report = sp.measure_tone(y / 4.0, freq)
    double = correct_double(words[1:-1], coefficients, words[0], words[-1])
    noise = float(np.max(np.std(y / 4.0 - double, axis=0)))
    return report, noise


def run_noise(mismatch, coefficients, n_words, seed):
    signal = cv.noise(*NOISE_BAND, NOISE_DBFS, seed=seed + 100, period_words=n_words)
    words = cv.adc_words(signal, n_words + 2, mismatch, start_word=-1)
    y = correct_exact(words[1:-1], coefficients, pad_before=words[0], pad_after=words[-1])
    ideal = cv.ideal_words(signal, n_words)
    flat = words.reshape(-1)
    clipped = ((flat == cv.CODE_MIN) | (flat == cv.CODE_MAX)).astype(np.int64)
    span = np.convolve(clipped, np.ones(2 * len(TAPS) + 1, dtype=np.int64), mode="same")
    keep = ~((span > 0).reshape(words.shape)[1:-1] | (y == cr.OUT_MIN) | (y == cr.OUT_MAX))
    offsets, firs = sp.fit_lanes(y / 4.0, ideal, keep, 12)
    freqs = signal.bins / signal.period
    images = sp.noise_image_theory(freqs, signal.spectrum, lambda f: sp.fir_response(firs, f) - 1.0)
    return max(images), max(sp.offset_theory(offsets))


def check_bypass(rng) -> int:
    """Samples that differ from 4x with zero coefficients."""
    words = rng.integers(cv.CODE_MIN, cv.CODE_MAX + 1, size=(4096, cv.LANES))
    zero = cr.Coefficients.zero()
    y = correct_exact(words[1:-1], zero, pad_before=words[0], pad_after=words[-1])
    return int(np.sum(y != 4 * words[1:-1]))


def check_widths(rng) -> list:
    """Intermediate values that leave their stated width under extreme stimulus."""
    failures = []
    offset_limits = cr.field_limits(cr.OFFSET_BITS)
    gain_limits = cr.field_limits(cr.GAIN_BITS)

    # Full-scale codes signed like h_j after each centre sample and against it
    # before, which gives the largest derivative at every centre
    steepest = np.zeros(512 * cv.LANES, dtype=np.int64)
    for centre in range(24, steepest.size - 24, 2 * len(TAPS) + 1):
        for j, h in enumerate(TAPS, start=1):
            steepest[centre + j] = cv.CODE_MAX if h > 0 else cv.CODE_MIN
            steepest[centre - j] = cv.CODE_MIN if h > 0 else cv.CODE_MAX
    steepest = steepest.reshape(-1, cv.LANES)
    for trial in range(8):
        if trial < 4:
            words = steepest if trial % 2 == 0 else -steepest - 1
        else:
            words = np.where(rng.random((512, cv.LANES)) < 0.5, cv.CODE_MAX, cv.CODE_MIN)
        sign = 1 if trial % 4 < 2 else 0
        coefficients = cr.Coefficients(np.full(cv.LANES, offset_limits[1 - sign]),
                                       np.full(cv.LANES, gain_limits[sign]),
                                       np.full(cv.LANES, gain_limits[trial % 2]))
        if trial >= 4:
            coefficients = cr.Coefficients(rng.choice(offset_limits, cv.LANES),
                                           rng.choice(gain_limits, cv.LANES),
                                           rng.choice(gain_limits, cv.LANES))
        _, path = correct_exact(words[1:-1], coefficients, pad_before=words[0],
                                pad_after=words[-1], keep=True)
        for name, value, bits in (("p", path.p, GAIN_ROWS_BITS),
                                  ("z", path.z, U_BITS + S_FRAC - U_FRAC),
                                  ("u", path.u, U_BITS), ("r", path.r, R_BITS),
                                  ("d", path.d, DERIV_BITS + DERIV_SHIFT),
                                  ("dr", path.dr, DERIV_BITS), ("q", path.q, SKEW_ROWS_BITS),
                                  ("a", path.a, U_BITS + A_FRAC - U_FRAC)):
            if not field_bits(value, bits):
                failures.append(f"{name} leaves {bits} bits in trial {trial}")
    return failures


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", type=int, default=8192)
    parser.add_argument("--seeds", type=int, default=8)
    args = parser.parse_args()

    rows, edge, uniform = budget_rows()
    print(f"K = {K_DIFF:.5f}, range-edge factor {edge:.3f}, uniform factor {uniform:.3f}")
    print("shares: image relative to the tone, offset as sine amplitude in LSB, noise in LSB rms "
          "at the 1 ps lane (level relative to the converter's quantization noise)")
    for point, target, share, derivation in rows:
        print(f"  {point:26s} {target:6s} {share:.3e} ({level_of(target, share):6.1f} dB)  "
              f"{derivation}")
    budget_ok = []
    for target, limit in (("image", IMAGE_TARGET_DBFS - MARGIN_DB),
                          ("offset", OFFSET_TARGET_DBFS - MARGIN_DB), ("noise", -MARGIN_DB)):
        total, level = total_level(target, rows)
        print(f"  sum of {target} shares {total:.3e} ({level:.1f} dB, limit {limit:.0f})")
        budget_ok.append((f"{target} shares {level:.1f} dB <= {limit:.0f}", level <= limit))

    rng = np.random.default_rng(1)
    failures = check_widths(rng)
    mismatched = check_bypass(rng)
    print(f"widths: {'all within their stated widths' if not failures else '; '.join(failures)}")
    print(f"bypass: {mismatched} samples differ from 4x")

    worst_image = worst_offset = worst_noise_image = worst_noise_offset = -300.0
    worst_rms = 0.0
    n_samples = cv.LANES * args.words
    for seed in range(1, args.seeds + 1):
        mismatch = cv.range_edge_mismatch(seed)
        coefficients = coefficients_for(mismatch)
        phases = np.random.default_rng(seed).uniform(0, 2 * np.pi, len(TONE_FREQS))
        line = []
        for nominal, phase in zip(TONE_FREQS, phases):
            freq = cv.coherent_frequency(nominal, n_samples)
            report, rms = run_tone(mismatch, coefficients, freq, args.words, phase)
            worst_image = max(worst_image, report.worst_image.level_dbfs)
            worst_offset = max(worst_offset, report.worst_offset.level_dbfs)
            worst_rms = max(worst_rms, rms)
            image, offset = report.worst_image.level_dbfs, report.worst_offset.level_dbfs
            line.append(f"{image:6.1f}/{offset:6.1f}")
        noise_image, noise_offset = run_noise(mismatch, coefficients, args.words, seed)
        worst_noise_image = max(worst_noise_image, noise_image)
        worst_noise_offset = max(worst_noise_offset, noise_offset)
        print(f"seed {seed}: tones image/offset " + " ".join(line)
              + f"; noise {noise_image:6.1f}/{noise_offset:6.1f}", flush=True)

    image_limit = IMAGE_TARGET_DBFS - MARGIN_DB
    offset_limit = OFFSET_TARGET_DBFS - MARGIN_DB
    noise_limit = QUANT_NOISE_LSB * 10.0 ** (-MARGIN_DB / 20.0)
    checks = budget_ok + [
        (f"K {K_DIFF:.5f} rounds to the specified {cr.K_SPEC}",
         round(K_DIFF, 4) == cr.K_SPEC),
        (f"tone images {worst_image:.1f} dBFS <= {image_limit:.0f}", worst_image <= image_limit),
        (f"tone offsets {worst_offset:.1f} dBFS <= {offset_limit:.0f}",
         worst_offset <= offset_limit),
        (f"noise images {worst_noise_image:.1f} dBFS <= {image_limit:.0f}",
         worst_noise_image <= image_limit),
        (f"noise offsets {worst_noise_offset:.1f} dBFS <= {offset_limit:.0f}",
         worst_noise_offset <= offset_limit),
        (f"rounding noise {worst_rms:.3f} LSB rms in the worst lane <= {noise_limit:.3f}",
         worst_rms <= noise_limit),
        ("widths", not failures),
        ("bypass exactly 4x", mismatched == 0),
    ]
    for label, passed in checks:
        print(f"{'PASS' if passed else 'FAIL'} {label}")
    return 0 if all(passed for _, passed in checks) else 1


if __name__ == "__main__":
    sys.exit(main())
