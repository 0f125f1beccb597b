"""Double-precision model of the 16-way interleaved converter and its stimulus."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

LANES = 16
CODE_MIN = -2048
CODE_MAX = 2047
FULL_SCALE = 2048.0
TS_PS = 1.0e12 / 5.76e9
PS = 1.0 / TS_PS


def dbfs_to_amplitude(level_dbfs: float) -> float:
    return FULL_SCALE * 10.0 ** (level_dbfs / 20.0)


def dbfs_to_rms(level_dbfs: float) -> float:
    return dbfs_to_amplitude(level_dbfs) / np.sqrt(2.0)


def sample_times(n_words: int, start_word: int = 0, delays=None) -> np.ndarray:
    """Sampling instants in Ts, shape (n_words, 16)."""
    words = np.arange(start_word, start_word + n_words, dtype=np.float64)
    times = LANES * words[:, None] + np.arange(LANES, dtype=np.float64)[None, :]
    if delays is not None:
        times = times + np.asarray(delays, dtype=np.float64)[None, :]
    return times


# Mismatch


@dataclass
class Mismatch:
    offset_lsb: np.ndarray = field(default_factory=lambda: np.zeros(LANES))
    gain: np.ndarray = field(default_factory=lambda: np.zeros(LANES))
    skew_ts: np.ndarray = field(default_factory=lambda: np.zeros(LANES))

    def __post_init__(self):
        self.offset_lsb = _lane_array(self.offset_lsb)
        self.gain = _lane_array(self.gain)
        self.skew_ts = _lane_array(self.skew_ts)

    @classmethod
    def zero(cls) -> "Mismatch":
        return cls()

    def scaled(self, factor: float) -> "Mismatch":
        return Mismatch(self.offset_lsb * factor, self.gain * factor, self.skew_ts * factor)

    def __add__(self, other: "Mismatch") -> "Mismatch":
        return Mismatch(self.offset_lsb + other.offset_lsb,
                        self.gain + other.gain,
                        self.skew_ts + other.skew_ts)


def _lane_array(values) -> np.ndarray:
    array = np.array(values, dtype=np.float64).reshape(-1)
    if array.shape != (LANES,):
        raise ValueError(f"expected {LANES} lane values, got shape {array.shape}")
    return array


def _edge_pattern(rng: np.random.Generator, limit: float) -> np.ndarray:
    # Two random lanes sit exactly at +limit and -limit, the other fourteen
    # are drawn inside and shifted so that the lane mean is zero.
    lanes = rng.permutation(LANES)
    inner = rng.uniform(-limit, limit, LANES - 2)
    inner -= inner.mean()
    peak = np.max(np.abs(inner))
    if peak > 0.95 * limit:
        inner *= 0.95 * limit / peak
    pattern = np.empty(LANES)
    pattern[lanes[0]] = limit
    pattern[lanes[1]] = -limit
    pattern[lanes[2:]] = inner
    return pattern


def range_edge_mismatch(seed: int) -> Mismatch:
    """Lane mean zero, extreme lanes at +-32 LSB, +-3 % and +-1 ps."""
    rng = np.random.default_rng(seed)
    return Mismatch(offset_lsb=_edge_pattern(rng, 32.0),
                    gain=_edge_pattern(rng, 0.03),
                    skew_ts=_edge_pattern(rng, 1.0 * PS))


def random_mismatch(seed: int, offset_lsb: float = 32.0, gain: float = 0.03,
                    skew_ps: float = 1.0) -> Mismatch:
    """Uniform mismatch within the given limits, lane mean zero."""
    rng = np.random.default_rng(seed)
    values = [rng.uniform(-limit, limit, LANES) for limit in (offset_lsb, gain, skew_ps * PS)]
    return Mismatch(*[v - v.mean() for v in values])


# Signals


class Signal:
    """Input signal in LSB, evaluated at the lane sampling instants."""

    def lanes(self, n_words: int, start_word: int = 0, delays=None) -> np.ndarray:
        raise NotImplementedError

    def __add__(self, other: "Signal") -> "Signal":
        return SignalSum([self, other])

    def __mul__(self, factor: float) -> "Signal":
        return ScaledSignal(self, float(factor))

    __rmul__ = __mul__


class SignalSum(Signal):
    def __init__(self, parts):
        self.parts = []
        for part in parts:
            self.parts.extend(part.parts if isinstance(part, SignalSum) else [part])

    def lanes(self, n_words, start_word=0, delays=None):
        return sum(part.lanes(n_words, start_word, delays) for part in self.parts)


class ScaledSignal(Signal):
    def __init__(self, signal: Signal, factor: float):
        self.signal = signal
        self.factor = factor

    def lanes(self, n_words, start_word=0, delays=None):
        return self.factor * self.signal.lanes(n_words, start_word, delays)


class Tone(Signal):
    def __init__(self, freq_fs: float, amplitude: float, phase: float = 0.0):
        self.freq_fs = float(freq_fs)
        self.amplitude = float(amplitude)
        self.phase = float(phase)

    def at(self, times) -> np.ndarray:
        # Reduce the cycle count before scaling by 2 pi, to keep the phase
        # exact over long runs.
        cycles = np.mod(self.freq_fs * np.asarray(times, dtype=np.float64), 1.0)
        return self.amplitude * np.sin(2.0 * np.pi * cycles + self.phase)

    def lanes(self, n_words, start_word=0, delays=None):
        return self.at(sample_times(n_words, start_word, delays))


class Noise(Signal):
    """Band-limited Gaussian noise, periodic over period_words words.

    The spectrum is drawn on the bins of one period, so the value at any
    instant is an exact trigonometric sum and a per-lane delay is an exact
    phase ramp.  Runs longer than one period repeat the same noise.
    """

    def __init__(self, f_lo_fs: float, f_hi_fs: float, rms: float, seed: int,
                 period_words: int = 1 << 16):
        self.f_lo_fs = float(f_lo_fs)
        self.f_hi_fs = float(f_hi_fs)
        self.rms = float(rms)
        self.period_words = int(period_words)
        self.period = LANES * self.period_words
        if not 0.0 <= self.f_lo_fs < self.f_hi_fs <= 0.5:
            raise ValueError("noise band must lie inside 0..fs/2")

        first = max(1, int(np.ceil(self.f_lo_fs * self.period)))
        last = min(self.period // 2 - 1, int(np.floor(self.f_hi_fs * self.period)))
        self.bins = np.arange(first, last + 1)
        rng = np.random.default_rng(seed)
        spectrum = rng.standard_normal(self.bins.size) + 1j * rng.standard_normal(self.bins.size)

        # Exact rms over one period: each bin b carries 2 |c_b|^2 of power.
        spectrum *= self.rms / np.sqrt(2.0 * np.sum(np.abs(spectrum) ** 2))
        self.spectrum = spectrum
        self._cache_key = None
        self._cache = None

    def spectrum_at(self, freqs_fs) -> np.ndarray:
        """One-sided complex amplitude c_b of the bins nearest freqs_fs."""
        index = np.rint(np.asarray(freqs_fs) * self.period).astype(np.int64) - self.bins[0]
        inside = (index >= 0) & (index < self.bins.size)
        values = np.zeros(index.shape, dtype=np.complex128)
        values[inside] = self.spectrum[index[inside]]
        return values

    def _period_lanes(self, delays) -> np.ndarray:
        key = tuple(np.asarray(delays, dtype=np.float64)) if delays is not None else None
        if key == self._cache_key and self._cache is not None:
            return self._cache
        offsets = np.arange(LANES, dtype=np.float64)
        if delays is not None:
            offsets = offsets + np.asarray(delays, dtype=np.float64)

        # s(16 n + c) = 2 Re sum_b c_b e^{j 2 pi b c / P} e^{j 2 pi (b mod W) n / W}
        words = self.period_words
        folded = np.mod(self.bins, words)
        table = np.empty((words, LANES))
        for lane in range(LANES):
            shifted = self.spectrum * np.exp(2j * np.pi * self.bins * (offsets[lane] / self.period))
            folded_spectrum = (np.bincount(folded, shifted.real, words)
                               + 1j * np.bincount(folded, shifted.imag, words))
            table[:, lane] = 2.0 * words * np.fft.ifft(folded_spectrum).real
        self._cache_key = key
        self._cache = table
        return table

    def lanes(self, n_words, start_word=0, delays=None):
        table = self._period_lanes(delays)
        rows = np.mod(np.arange(start_word, start_word + n_words), self.period_words)
        return table[rows]


def tone(freq_fs: float, level_dbfs: float, phase: float = 0.0) -> Tone:
    return Tone(freq_fs, dbfs_to_amplitude(level_dbfs), phase)


def noise(f_lo_fs: float, f_hi_fs: float, level_dbfs: float, seed: int,
          period_words: int = 1 << 16) -> Noise:
    return Noise(f_lo_fs, f_hi_fs, dbfs_to_rms(level_dbfs), seed, period_words)


def coherent_frequency(freq_fs: float, n_samples: int) -> float:
    """Nearest frequency on an odd FFT bin of an n_samples block."""
    exact = freq_fs * n_samples
    index = int(np.rint(exact))
    if index % 2 == 0:
        index += 1 if exact >= index or index == 0 else -1
    return index / n_samples


# Conversion


def quantize_codes(values: np.ndarray) -> np.ndarray:
    return np.clip(np.rint(values), CODE_MIN, CODE_MAX).astype(np.int16)


def adc_words(signal: Signal, n_words: int, mismatch: Mismatch, quantize: bool = True,
              start_word: int = 0, thermal_lsb: float = 0.0, seed: int = 0) -> np.ndarray:
    """Converter output, shape (n_words, 16).

    Lane k samples at (m + skew_ts[k]) Ts and applies x = (1 + gain[k]) s +
    offset_lsb[k].  Returns float64 before quantization and int16 after.
    """
    values = signal.lanes(n_words, start_word, mismatch.skew_ts)
    values = (1.0 + mismatch.gain)[None, :] * values + mismatch.offset_lsb[None, :]
    if thermal_lsb > 0.0:
        values = values + thermal_lsb * np.random.default_rng(seed).standard_normal(values.shape)
    if quantize:
        return quantize_codes(values)
    return values


def ideal_words(signal: Signal, n_words: int, start_word: int = 0) -> np.ndarray:
    """The signal at the nominal instants, no mismatch and no quantization."""
    return signal.lanes(n_words, start_word, None)


# Stimulus events


@dataclass
class Events:
    """Word ranges are (first_word, n_words) in absolute word numbers."""

    valid_drops: list = field(default_factory=list)
    rx_gaps: list = field(default_factory=list)
    gap_level: float = 0.0
    agc_steps: list = field(default_factory=list)        # (word, step_db)
    clip_bursts: list = field(default_factory=list)      # (first_word, n_words, boost_db)


@dataclass
class Stimulus:
    data: np.ndarray          # int16 (n_words, 16), junk where valid is low
    valid: np.ndarray         # bool per word
    rx_window: np.ndarray     # bool per word
    agc_step: np.ndarray      # bool per word, high on the first word at the new gain
    envelope: np.ndarray      # float64 (n_words, 16), gain applied to the signal
    ideal: np.ndarray         # float64 (n_words, 16), enveloped signal at the nominal instants
    start_word: int = 0


def _word_mask(ranges, n_words: int, start_word: int) -> np.ndarray:
    mask = np.zeros(n_words, dtype=bool)
    for first, length in ranges:
        lo = max(first - start_word, 0)
        hi = min(first + length - start_word, n_words)
        if hi > lo:
            mask[lo:hi] = True
    return mask


def envelope(events: Events, n_words: int, start_word: int = 0):
    """Signal gain per sample and the AGC strobe per word."""
    words = np.arange(start_word, start_word + n_words)
    gain_db = np.zeros(n_words)
    strobe = np.zeros(n_words, dtype=bool)
    for word, step_db in sorted(events.agc_steps):
        gain_db[words >= word] += step_db
        if start_word <= word < start_word + n_words:
            strobe[word - start_word] = True
    for first, length, boost_db in events.clip_bursts:
        gain_db[_word_mask([(first, length)], n_words, start_word)] += boost_db
    scale = 10.0 ** (gain_db / 20.0)
    scale[_word_mask(events.rx_gaps, n_words, start_word)] *= events.gap_level
    return np.repeat(scale[:, None], LANES, axis=1), strobe


def stimulus(signal: Signal, n_words: int, mismatch: Mismatch, events: Events | None = None,
             start_word: int = 0, thermal_lsb: float = 0.0, seed: int = 0) -> Stimulus:
    """Converter output with valid drops, receive gaps, AGC steps and clip bursts.

    Words with valid low carry random codes, so a design that uses them
    instead of forcing zero is caught.
    """
    events = events or Events()
    scale, strobe = envelope(events, n_words, start_word)
    sampled = signal.lanes(n_words, start_word, mismatch.skew_ts) * scale
    values = (1.0 + mismatch.gain)[None, :] * sampled + mismatch.offset_lsb[None, :]
    rng = np.random.default_rng(seed)
    if thermal_lsb > 0.0:
        values = values + thermal_lsb * rng.standard_normal(values.shape)
    data = quantize_codes(values)

    valid = ~_word_mask(events.valid_drops, n_words, start_word)
    junk = rng.integers(CODE_MIN, CODE_MAX + 1, size=(int(np.sum(~valid)), LANES))
    data[~valid] = junk.astype(np.int16)
    rx_window = ~_word_mask(events.rx_gaps, n_words, start_word)
    ideal = signal.lanes(n_words, start_word, None) * scale
    return Stimulus(data, valid, rx_window, strobe, scale, ideal, start_word)


def raw_clip(data: np.ndarray) -> np.ndarray:
    """Per word: some lane holds a raw clip code."""
    return np.any((data == CODE_MIN) | (data == CODE_MAX), axis=1)
