"""Correction path equations of the interface specification, bit-exact and in double precision."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

from converter import LANES, Mismatch

DIFF_TAPS = np.array([257, -116, 64, -36, 20, -10, 4, -1], dtype=np.int64)
# Minimax differentiator gain of the interface specification
K_SPEC = 1.0411

# Taps as signed powers of two: (tap j, sign, exponent)
DIFF_DIGITS = ((1, 1, 8), (1, 1, 0),
               (2, -1, 7), (2, 1, 4), (2, -1, 2),
               (3, 1, 6),
               (4, -1, 5), (4, -1, 2),
               (5, 1, 4), (5, 1, 2),
               (6, -1, 3), (6, -1, 1),
               (7, 1, 2),
               (8, -1, 0))
BOOTH_BITS = 10
BOOTH_DIGITS = 5

# Rounding constants of u, d and a
GAIN_BIAS = 3
DIFF_BIAS = 16
OUT_BIAS = 33

OFFSET_BITS = 13
GAIN_BITS = 12
SKEW_BITS = 12
OFFSET_LSB = 2.0 ** -6
GAIN_LSB = 2.0 ** -16
SKEW_LSB = 2.0 ** -18
OUT_MIN = -8192
OUT_MAX = 8191


def field_limits(bits: int):
    return -(1 << (bits - 1)), (1 << (bits - 1)) - 1


@dataclass
class Coefficients:
    offset: np.ndarray   # int, LSB 2^-6 input LSB
    gain: np.ndarray     # int, LSB 2^-16
    skew: np.ndarray     # int, LSB K 2^-18 Ts

    @classmethod
    def zero(cls) -> "Coefficients":
        zeros = np.zeros(LANES, dtype=np.int64)
        return cls(zeros.copy(), zeros.copy(), zeros.copy())

    def as_list(self) -> list:
        return [int(v) for v in np.concatenate([self.offset, self.gain, self.skew])]

    def applied_gain(self) -> np.ndarray:
        return (self.gain >> 2) * 2.0 ** -14

    def applied_skew_ts(self) -> np.ndarray:
        """Skew removed per unit differentiator gain, in Ts."""
        return (self.skew >> 2) * 2.0 ** -16


def _to_field(values, lsb: float, bits: int) -> np.ndarray:
    low, high = field_limits(bits)
    return np.clip(np.rint(np.asarray(values) / lsb), low, high).astype(np.int64)


def coefficients_for(mismatch: Mismatch, k_diff: float = K_SPEC) -> Coefficients:
    """Fields a host would load to cancel a known mismatch.

    The lane applies its gain before the offset, so the offset is scaled by
    the correcting gain.
    """
    gain = 1.0 / (1.0 + mismatch.gain) - 1.0
    offset = mismatch.offset_lsb * (1.0 + gain)
    skew = mismatch.skew_ts / k_diff
    return Coefficients(_to_field(offset, OFFSET_LSB, OFFSET_BITS),
                        _to_field(gain, GAIN_LSB, GAIN_BITS),
                        _to_field(skew, SKEW_LSB, SKEW_BITS))


def differentiator_gain(freq_fs) -> np.ndarray:
    """|D(w)| / (256 w), the factor the skew correction is scaled by at freq_fs."""
    omega = 2.0 * np.pi * np.asarray(freq_fs, dtype=np.float64)
    taps = np.arange(1, DIFF_TAPS.size + 1)
    response = 2.0 * np.sum(DIFF_TAPS[None, :] * np.sin(np.multiply.outer(omega.reshape(-1), taps)),
                            axis=1)
    return (response / (256.0 * omega.reshape(-1))).reshape(omega.shape)


def _row_loss(digits: np.ndarray, dropped_bits: int) -> np.ndarray:
    """Mean loss of a floored partial-product row, in its kept LSB.

    The multiplicand's low bits are taken as uniform.  A negative row also
    loses the carry-in of its one's complement, and a row of digit 2 has one
    random bit fewer.
    """
    step = 2.0 ** -dropped_bits
    loss = {0: 0.0, 1: (1.0 - step) / 2.0, -1: step + (1.0 - step) / 2.0,
            2: (1.0 - 2.0 * step) / 2.0, -2: step + 0.5}
    return np.choose(np.asarray(digits) + 2, [loss[-2], loss[-1], loss[0], loss[1], loss[2]])


def path_offset(coefficients: Coefficients) -> np.ndarray:
    """Mean offset (LSB) that the path's own rounding adds to each lane.

    The product cuts lose according to the lane's Booth digits, and the
    rounding of dr adds a quarter of its LSB on average, which the lane's
    skew turns into an offset.  Every floor is taken to drop a uniform
    fraction, and the differentiator's rows lose exactly what its constant
    restores.
    """
    gain_digits = booth_digits(coefficients.gain >> 2)
    gain_loss = sum(_row_loss(gain_digits[i], 8 - 2 * i) for i in range(BOOTH_DIGITS - 1))
    skew_digits = -booth_digits(coefficients.skew >> 2)
    skew_loss = sum(_row_loss(skew_digits[i], 5 - 2 * i) for i in range(3))
    u_floor = 3.0 / 8.0          # in 1/16 LSB
    y_floor = 63.0 / 128.0       # in 1/4 LSB
    dr_rounding = 0.25 * 8.0     # LSB/Ts
    return ((GAIN_BIAS - gain_loss) * 2.0 ** -6 - u_floor / 16.0
            + (OUT_BIAS - skew_loss) * 2.0 ** -8 - y_floor / 4.0
            - coefficients.applied_skew_ts() * dr_rounding)


def residual(mismatch: Mismatch, coefficients: Coefficients, freq_fs):
    """Offset (LSB), gain and skew (Ts) left on each lane after correction.

    The offset includes the path's own rounding.  Gain and skew are those a
    tone at freq_fs sees, so they include the differentiator's gain at that
    frequency and the neighbours' own errors.  The last axis holds the lanes.
    """
    offset = (mismatch.offset_lsb * (1.0 + coefficients.applied_gain())
              - coefficients.offset * OFFSET_LSB + path_offset(coefficients))
    error = lane_response(mismatch, coefficients, freq_fs) - 1.0
    omega = 2.0 * np.pi * np.asarray(freq_fs, dtype=np.float64)[..., None]
    return offset, error.real, error.imag / omega


def _neighbour_sum(r: np.ndarray) -> np.ndarray:
    """sum_j h_j (r[m+j] - r[m-j]) over a flat stream padded by 8 on each side."""
    taps = DIFF_TAPS.size
    length = r.size - 2 * taps
    total = np.zeros(length, dtype=r.dtype)
    for j, h in enumerate(DIFF_TAPS, start=1):
        total += h * (r[taps + j:taps + j + length] - r[taps - j:taps - j + length])
    return total


def booth_digits(values) -> np.ndarray:
    """Radix-4 Booth digits B_0..B_4 of 10-bit values, digit index first."""
    field = np.asarray(values, dtype=np.int64) & ((1 << BOOTH_BITS) - 1)
    padded = field << 1          # bit k of the value is bit k + 1 here
    digits = [((padded >> (2 * i)) & 1) + ((padded >> (2 * i + 1)) & 1)
              - 2 * ((padded >> (2 * i + 2)) & 1) for i in range(BOOTH_DIGITS)]
    return np.stack(digits)


def booth_rows(digits: np.ndarray, multiplicand: np.ndarray, cut: int) -> np.ndarray:
    """Sum of partial-product rows floored at 2^cut.

    Rows with their LSB below the cut are formed as one's complements when
    the digit is negative and floored, the others are exact.
    """
    total = np.zeros(np.broadcast_shapes(digits.shape[1:], multiplicand.shape), dtype=np.int64)
    for i, digit in enumerate(digits):
        if 2 * i >= cut:
            total += (digit * multiplicand) << (2 * i - cut)
        else:
            row = digit * multiplicand - (digit < 0)
            total += (row << (2 * i)) >> cut
    return total


def differentiator_exact(r: np.ndarray) -> np.ndarray:
    """d over a flat stream of r padded by 8 on each side."""
    taps = DIFF_TAPS.size
    length = r.size - 2 * taps
    d = np.full(length, DIFF_BIAS, dtype=np.int64)
    for tap, sign, exponent in DIFF_DIGITS:
        ahead = r[taps + tap:taps + tap + length]
        behind = r[taps - tap:taps - tap + length]
        ra, rb = (ahead, behind) if sign > 0 else (behind, ahead)
        d += ((ra << exponent) >> 7) + (((-rb - 1) << exponent) >> 7)
    return d


def correct_exact(x: np.ndarray, coefficients: Coefficients, valid=None,
                  pad_before=None, pad_after=None) -> np.ndarray:
    """Bit-exact output words, int64 (n_words, 16) in 1/4 LSB.

    The words next to the block are pad_before and pad_after (one word each,
    treated as valid), or invalid words when not given.  Invalid words give
    zero output and x = 0 to their neighbours.
    """
    x = np.asarray(x, dtype=np.int64)
    n_words = x.shape[0]
    valid = np.ones(n_words, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
    edge = np.zeros((1, LANES), dtype=np.int64)
    before = edge if pad_before is None else np.asarray(pad_before, dtype=np.int64).reshape(1, LANES)
    after = edge if pad_after is None else np.asarray(pad_after, dtype=np.int64).reshape(1, LANES)
    words = np.concatenate([before, np.where(valid[:, None], x, 0), after])

    # Gain, offset and the differentiator input
    gain_digits = booth_digits(coefficients.gain >> 2)[:, None, :]
    p = booth_rows(gain_digits, words, 8)
    z = 64 * words + p - coefficients.offset[None, :] + GAIN_BIAS
    u = z >> 2
    r = (u >> 7).reshape(-1)

    # Differentiator over the flat stream
    taps = DIFF_TAPS.size
    d = differentiator_exact(r[LANES - taps:r.size - LANES + taps]).reshape(n_words, LANES)
    dr = d >> 1

    # Skew correction, which subtracts through negated digits, and output rounding
    skew_digits = -booth_digits(coefficients.skew >> 2)[:, None, :]
    q = booth_rows(skew_digits, dr, 5)
    a = 16 * u[1:-1] + q + OUT_BIAS
    y = np.clip(a >> 6, OUT_MIN, OUT_MAX)
    return np.where(valid[:, None], y, 0)


def correct_double(x: np.ndarray, coefficients: Coefficients, pad_before=None,
                   pad_after=None) -> np.ndarray:
    """The same equations without internal rounding, in input LSB."""
    x = np.asarray(x, dtype=np.float64)
    n_words = x.shape[0]
    edge = np.zeros((1, LANES))
    before = edge if pad_before is None else np.asarray(pad_before, dtype=np.float64).reshape(1, LANES)
    after = edge if pad_after is None else np.asarray(pad_after, dtype=np.float64).reshape(1, LANES)
    words = np.concatenate([before, x, after])
    u = words * (1.0 + coefficients.applied_gain())[None, :] - coefficients.offset * OFFSET_LSB
    r = u.reshape(-1)
    taps = DIFF_TAPS.size
    d = _neighbour_sum(r[LANES - taps:r.size - LANES + taps]).reshape(n_words, LANES)
    return u[1:-1] - coefficients.applied_skew_ts()[None, :] * d / 256.0


def lane_response(mismatch: Mismatch, coefficients: Coefficients, freq_fs) -> np.ndarray:
    """Complex response of each corrected lane to e^{j w t}, shape (..., 16).

    This is the double-precision correction path evaluated exactly for one
    frequency, including the neighbours' own gain and skew seen by the
    differentiator, so that c - 1 is the residual error of the lane.
    """
    freqs = np.asarray(freq_fs, dtype=np.float64)
    omega = 2.0 * np.pi * freqs[..., None]
    lanes = np.arange(LANES)
    gain = (1.0 + mismatch.gain) * (1.0 + coefficients.applied_gain())
    sampled = gain * np.exp(1j * omega * mismatch.skew_ts)
    slope = np.zeros(np.broadcast_shapes(omega.shape, (LANES,)), dtype=np.complex128)
    for j, h in enumerate(DIFF_TAPS, start=1):
        ahead = sampled[..., (lanes + j) % LANES] * np.exp(1j * omega * j)
        behind = sampled[..., (lanes - j) % LANES] * np.exp(-1j * omega * j)
        slope += h * (ahead - behind)
    return sampled - coefficients.applied_skew_ts() * slope / 256.0
