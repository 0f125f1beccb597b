"""Loop model of the Pecos-TIADC calibration: capture, statistics, loops and freezes."""

from __future__ import annotations

import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pymodel"))
import converter  # noqa: E402
import spurs  # noqa: E402

LANES = 16
DIFF_TAPS = np.array([247, -111, 62, -36, 20, -10, 4, -1], dtype=np.int64)
TAP_LIMIT = 4095
OFFSET_RANGE = (-4096, 4095)
GAIN_RANGE = (-2048, 2047)
SKEW_RANGE = (-1510, 1510)           # 1 ps of the lane mean
RANGES = (OFFSET_RANGE, GAIN_RANGE, SKEW_RANGE)
MEAN_WORDS_MAX = 1 << 18
BLOCK_WORDS = 64
BLOCKS_MAX = 1 << 10
ERROR_LIMIT = 1 << 23
OFFSET_TEST_LIMIT = 40 * 64          # 40 LSB in offset LSBs
# Last window word to the loop commit: the word-serial engine commits in
# n_last + 8192 and the full-width engine before it in n_last + 1024. The
# next accumulation's first candidate follows two words after the commit, so
# the delay decides the window phases of every later update.
COMMIT_DELAY = 8192
FULL_WIDTH_COMMIT_DELAY = 1024

# Reason codes
LEARNED, DISABLED, MODE, LOW_POWER, CLIPPING, OFFSET_TONE, SPREAD, NYQUIST, NEAR_DC = range(9)
REASON_NAMES = {0: "learned", 1: "disabled", 2: "mode", 3: "low power", 4: "clipping",
                5: "offset tone", 6: "spread", 7: "near fs/2", 8: "near DC"}


# Capture schedule

LFSR_WIDTH = 23
LFSR_SEED = 0x5A5A5A
DITHER_SEED = 0xACE1
_SPACING_CACHE: list[int] = []


def lfsr_spacings(count: int) -> np.ndarray:
    """Window spacings from the x^23 + x^18 + 1 LFSR, five new bits per window."""
    mask = (1 << LFSR_WIDTH) - 1
    if len(_SPACING_CACHE) < count:
        state = LFSR_SEED
        spacings = []
        for _ in range(count):
            for _ in range(5):
                bit = ((state >> 22) ^ (state >> 17)) & 1
                state = ((state << 1) | bit) & mask
            spacings.append(32 + (state & 31))
        _SPACING_CACHE[:] = spacings
    return np.array(_SPACING_CACHE[:count], dtype=np.int64)


def dither_next(state: int) -> int:
    """Sixteen steps of the x^16 + x^14 + x^13 + x^11 + 1 rounding LFSR."""
    for _ in range(16):
        bit = ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1
        state = ((state << 1) | bit) & 0xFFFF
    return state


# Configuration


@dataclass
class StepCfg:
    shift_start: int = 1
    shift_final: int = 7
    gear_updates: int = 4
    leak_shift: int = 0
    step_max: int = 1024


@dataclass
class Config:
    log_windows: int = 12
    loop_enable: tuple = (True, True, True)
    steps: tuple = field(default_factory=lambda: (StepCfg(shift_final=6), StepCfg(), StepCfg()))
    qual_level: int = 1920
    power_floor: int = 4096
    clip_shift: int = 2
    spread_shift: int = 3
    nyquist_shift: int = 6
    dc_shift: int = 8
    conc_shift: int = 2
    agc_holdoff: int = 256
    rx_holdoff: int = 256
    conv_threshold: int = 64
    conv_count: int = 4
    div_threshold: int = 1024
    div_count: int = 8
    skew_stat: str = "gaincomp"      # plain, gaincomp, cancel
    gain_stat: str = "plain"         # plain, annih
    joint: str = ""                  # ls_full, ls_cancel: double-precision references for a tone
    saturate_tap: bool = True        # False: discard windows that reach the level
    offset_zero_sum: bool = True     # False: plain mean subtraction with >> 4
    conc_detector: bool = True
    spread_test: bool = True
    gear_per_loop: bool = True
    dither: bool = True              # False: steps rounded towards minus infinity
    dither_seed: int = DITHER_SEED
    arith: str = "wide"              # wide: full-width sums; word: 15-bit mantissas, 20-bit words
    commit_delay: int = COMMIT_DELAY


# Stimulus


@dataclass
class Case:
    name: str
    signal_fn: object                 # update index -> converter.Signal
    mismatch: converter.Mismatch
    freq_fs: float | None             # tone frequency for image theory, None for noise
    level_dbfs: float
    events: converter.Events = field(default_factory=converter.Events)
    skew_step: tuple | None = None    # (word, lane, delta_ts)
    step_after: tuple | None = None   # (updates, lane, delta_ts): skew step after that commit
    updates: int = 40
    noise_band: tuple | None = None
    preload: bool = False             # start from the true coefficients
    log_windows: int | None = None


@dataclass
class UpdateData:
    start: int
    end: int
    span: np.ndarray                  # raw codes of words start-1 .. end, zero where invalid
    qualified: np.ndarray             # per span word, counted by the lane means
    window_words: np.ndarray          # span index of word n of every qualified window
    clip_windows: int
    mismatch: converter.Mismatch      # mismatch at the end of the update


def _holdoff_mask(ranges_after, first, count, holdoff):
    mask = np.zeros(count, dtype=bool)
    for start in ranges_after:
        lo = max(start - first, 0)
        hi = min(start + holdoff - first, count)
        if hi > lo:
            mask[lo:hi] = True
    return mask


def word_ok(events: converter.Events, first: int, count: int, cfg: Config,
            valid: np.ndarray, rx: np.ndarray) -> np.ndarray:
    rx_rise = [a + n for a, n in events.rx_gaps]
    agc = [w for w, _ in events.agc_steps]
    blocked = _holdoff_mask(rx_rise, first, count, cfg.rx_holdoff)
    blocked |= _holdoff_mask(agc, first, count, cfg.agc_holdoff)
    return valid & rx & ~blocked


def mismatch_at(case: Case, word: int) -> converter.Mismatch:
    if case.skew_step is not None and word >= case.skew_step[0]:
        delta = np.zeros(LANES)
        delta[case.skew_step[1]] = case.skew_step[2]
        return case.mismatch + converter.Mismatch(np.zeros(LANES), np.zeros(LANES), delta)
    return case.mismatch


def _convert(case: Case, signal, first: int, count: int):
    """Raw codes, valid, rx, clip per word; splits at a mismatch step."""
    cuts = [first, first + count]
    if case.skew_step is not None and first < case.skew_step[0] < first + count:
        cuts = [first, case.skew_step[0], first + count]
    parts = []
    for lo, hi in zip(cuts[:-1], cuts[1:]):
        stim = converter.stimulus(signal, hi - lo, mismatch_at(case, lo), case.events,
                                  start_word=lo, seed=lo)
        parts.append(stim)
    data = np.concatenate([p.data for p in parts]).astype(np.int64)
    valid = np.concatenate([p.valid for p in parts])
    rx = np.concatenate([p.rx_window for p in parts])
    data[~valid] = 0
    return data, valid, rx


def build_update(case: Case, cfg: Config, update: int, start: int, window_index: int):
    """Run the capture schedule of one accumulation on the converter stimulus."""
    signal = case.signal_fn(update)
    n_windows = 1 << cfg.log_windows
    chunk = 1 << 16
    spans, masks, words = [], [], []
    clips = 0
    cycle = start
    first = start - 1                 # first word kept from this chunk
    found = 0
    while found < n_windows:
        spacings = lfsr_spacings(window_index + chunk // 32 + 8)
        data, valid, rx = _convert(case, signal, first - 1, chunk + 3)
        ok = word_ok(case.events, first - 1, chunk + 3, cfg, valid, rx)
        rawclip = converter.raw_clip(data) & valid

        # Word w sits at index w - first + 1 and needs its neighbours to be good
        qualified = np.zeros(chunk + 3, dtype=bool)
        qualified[1:-1] = ok[:-2] & ok[1:-1] & ok[2:]
        last = None
        while found < n_windows and cycle < first + chunk:
            index = cycle - first + 1
            if qualified[index] and qualified[index + 1]:
                words.append(cycle - (start - 1))
                clips += int(rawclip[index] or rawclip[index + 1])
                found += 1
                last = cycle
            cycle += int(spacings[window_index])
            window_index += 1
        keep = chunk if found < n_windows else last - first + 2
        spans.append(data[1:keep + 1].astype(np.int16))
        masks.append(qualified[1:keep + 1].copy())
        first += chunk
    span = np.concatenate(spans)
    qualified = np.concatenate(masks)
    qualified[0] = False              # word before the first candidate
    qualified[-1] = False             # word n+1 of the last window
    end = start - 1 + span.shape[0] - 1
    return UpdateData(start=start, end=end, span=span, qualified=qualified,
                      window_words=np.array(words, dtype=np.int64), clip_windows=clips,
                      mismatch=mismatch_at(case, end)), window_index


def build_case(case: Case, cfg: Config, start: int = 1024):
    updates = []
    window_index = 0
    for update in range(case.updates):
        if case.step_after is not None and update == case.step_after[0]:
            # The sweep switches to the stepped stimulus in the cycle after the commit
            case = replace(case, skew_step=(start - 1, *case.step_after[1:]))
        data, window_index = build_update(case, cfg, update, start, window_index)
        updates.append(data)
        start = data.end - 1 + cfg.commit_delay + 2
    return updates


def lead(value: int) -> int:
    """Position of the leading one, -1 for zero."""
    return int(value).bit_length() - 1


def asr(value: int, shift: int) -> int:
    return value >> shift if shift >= 0 else value << -shift


ZERO_SUM_PASSES = 2


def zero_sum(values: list[int], limits, start: int) -> list[int]:
    """Two spread passes over the lanes free to move, then the settle pass.

    Lanes are visited from lane `start` on. A spread pass shares |T| over the
    lanes not at the limit it pushes toward, one more to the first `rest`
    of them. The settle pass carries what clamps left from lane to lane.
    """
    lo, hi = limits
    vector = list(values)
    order = [(start + k) % LANES for k in range(LANES)]
    for _ in range(ZERO_SUM_PASSES):
        total = sum(vector)
        sign = 1 if total >= 0 else -1
        free = [v > lo if total >= 0 else v < hi for v in vector]
        share, rest = divmod(abs(total), sum(free)) if total else (0, 0)
        rank = 0
        for lane in order:
            extra = 1 if free[lane] and rank < rest else 0
            rank += free[lane]
            vector[lane] = min(max(vector[lane] - sign * (share + extra), lo), hi)
    remainder = sum(vector)
    for lane in order:
        settled = min(max(vector[lane] - remainder, lo), hi)
        remainder += settled - vector[lane]
        vector[lane] = settled
    return vector


def commit_vector(active: list[int], steps: list[int], limits, exact: bool,
                  start: int) -> list[int]:
    """Add and clamp, then the zero-sum fill."""
    lo, hi = limits
    if not exact:
        # Zero-sum step by mean subtraction alone: the remainder accumulates
        mean = sum(steps) >> 4
        return [min(max(a + s - mean, lo), hi) for a, s in zip(active, steps)]
    vector = [min(max(a + s, lo), hi) for a, s in zip(active, steps)]
    return zero_sum(vector, limits, start)


@dataclass
class LoopState:
    gear: int = 0
    conv_run: int = 0
    div_run: int = 0
    converged: bool = False
    diverged: bool = False
    clamped: bool = False
    updates: int = 0
    last_step: int = 0
    reason: int = 0
    learned: bool = False


def window_statistics(taps: np.ndarray, level: int, saturate: bool):
    """Lane powers and neighbour products of the windows, v[16] is lane 0 of word n+1."""
    if saturate:
        taps = np.clip(taps, -level, level)
        keep = np.ones(taps.shape[0], dtype=bool)
    else:
        keep = ~np.any(np.abs(taps) >= level, axis=1)
    t = taps[keep]
    P = (t[:, :LANES] * t[:, :LANES]).sum(axis=0)
    R = (t[:, :LANES] * t[:, 1:]).sum(axis=0)
    return [int(v) for v in P], [int(v) for v in R], int(keep.sum())


def span_statistics(data: UpdateData, offset, gain, skew, level: int, saturate: bool):
    """Exact tap over the accumulation: window statistics, lane means and block sums."""
    y = correct_stream(data.span, offset, gain, skew)
    s = np.maximum(y >> 1, -TAP_LIMIT)

    # Windows: lanes 0..15 of word n and lane 0 of word n+1
    n = data.window_words
    taps = np.concatenate([s[n], s[n + 1, 0:1]], axis=1)
    P, R, used = window_statistics(taps, level, saturate)

    # Lane means over the first 2^18 qualified words
    sel = np.nonzero(data.qualified)[0][:MEAN_WORDS_MAX]
    M = [int(v) for v in s[sel].sum(axis=0, dtype=np.int64)]

    # Block averages of lane 0 minus lane 1
    blocks = min(sel.size // BLOCK_WORDS, BLOCKS_MAX)
    pair = (s[sel[:blocks * BLOCK_WORDS], 0] - s[sel[:blocks * BLOCK_WORDS], 1]).astype(np.int64)
    a = pair.reshape(blocks, BLOCK_WORDS).sum(axis=1) >> 7
    return P, R, used, M, int(sel.size), int(a.sum()), int((a * a).sum()), blocks


# Word-serial arithmetic: every statistic read through its class shift as a
# mantissa, errors and steps in words. The widths are class attributes so
# that the study can try others.


def mag(value: int) -> int:
    return value if value >= 0 else -value - 1


def word_lead(value: int) -> int:
    return max(int(value).bit_length() - 1, 0)


class WordStats:
    word = 20          # datapath word
    chain = 40         # skew prefix sums, two words
    mantissa = 15      # signed mantissa of a statistic
    operand = 13       # magnitude bits of the skew operands a, b, dp, dr
    guard = 4          # guard bits of the skew prefix sums

    def __init__(self, P, R, M):
        self.e = self.class_shift(list(P) + [mag(r) for r in R])
        self.f = self.class_shift([mag(m) for m in M])
        self.p = [v >> self.e for v in P]
        self.r = [v >> self.e for v in R]
        self.m = [v >> self.f for v in M]
        self.SP, self.SR, self.SM = sum(self.p), sum(self.r), sum(self.m)
        self.dp = [16 * v - self.SP for v in self.p]
        self.dr = [16 * v - self.SR for v in self.r]
        self.dm = [16 * v - self.SM for v in self.m]

    def class_shift(self, magnitudes) -> int:
        ored = 0
        for value in magnitudes:
            ored |= value
        return max(0, ored.bit_length() - (self.mantissa - 1))

    def sat(self, value: int, width: int = 0) -> int:
        limit = 1 << ((width or self.word) - 1)
        return min(max(value, -limit), limit - 1)

    def shift(self, value: int, shift: int, width: int = 0) -> int:
        """sh(x, k): right shift for k >= 0, left shift saturating to the word for k < 0."""
        return value >> shift if shift >= 0 else self.sat(value << -shift, width)

    def low_power(self, W, power_floor):
        k = self.e - W - 4
        scaled = power_floor >> k if k >= 0 else power_floor << -k
        return self.SP < min(scaled, (1 << (self.word - 1)) - 1)

    def offset_errors(self, C):
        return [self.shift(d, word_lead(C) - 1 - self.f) for d in self.dm]

    def offset_test(self, C, offsets):
        kc = word_lead(C)
        cm = C >> (kc - 7) if kc >= 7 else C << (7 - kc)
        mo = sum(offsets) >> 4
        return any(abs(((cm * (o - mo)) >> 7) + n) > 20 * cm
                   for o, n in zip(offsets, self.offset_errors(C)))

    def concentration_test(self, bsum, bsq, W, conc_shift):
        h = max(0, (bsq >> 10).bit_length() - 18)
        h += h & 1
        bq = bsq >> (10 + h)
        bs = (bsum >> 10) >> (h // 2)
        x = self.p[0] + self.p[1] - 2 * self.r[0]
        return bq - bs * bs > self.shift(x, W + conc_shift + h + 2 - self.e)

    def spread(self, spread_shift):
        limit = self.SP >> spread_shift
        return max(abs(v) for v in self.dp + self.dr) > limit

    def gain_errors(self):
        return [self.shift(-d, word_lead(self.SP) - 15) for d in self.dp]

    def skew_errors(self):
        k = max(0, self.SP.bit_length() - self.operand)
        a = self.SP >> k
        b = min(max(self.SR >> k, -(1 << self.operand)), (1 << self.operand) - 1)
        ored = 0
        for u, v in zip(self.dp, self.dr):
            ored |= mag(u) | mag(v)
        d = max(0, ored.bit_length() - self.operand)
        dp = [v >> d for v in self.dp]
        dr = [v >> d for v in self.dr]
        sq = word_lead(a * (max(0, a - b) >> 1)) + k - d - 15
        p = [0] * LANES
        for lane in range(LANES - 1):
            q = 2 * (a * dr[lane]) - b * dp[lane] - b * dp[lane + 1]
            p[lane + 1] = self.sat(p[lane] + self.shift(q, sq - self.guard, self.chain), self.chain)
        pm = sum(v >> self.guard for v in p)
        return [self.sat(self.sat(pm - v, self.chain) >> self.guard) for v in p]


class Calibrator:
    def __init__(self, cfg: Config):
        self.cfg = cfg
        self.offset = [0] * LANES
        self.gain = [0] * LANES
        self.skew = [0] * LANES
        self.loops = [LoopState(), LoopState(), LoopState()]
        self.update_count = 0
        self.dither = cfg.dither_seed
        self.log = []

    def gear_count(self, loop: int) -> int:
        """Gear k of the loop: one more every GEAR_UPDATES learned updates up to the final shift."""
        step = self.cfg.steps[loop]
        learned = self.loops[loop].gear if self.cfg.gear_per_loop else self.update_count
        return min(learned // max(step.gear_updates, 1), max(step.shift_final - step.shift_start, 0))

    def shift(self, loop: int) -> int:
        step = self.cfg.steps[loop]
        return min(step.shift_start + self.gear_count(loop), step.shift_final)

    def step_limit(self, loop: int) -> int:
        """STEP_MAX, halved with every gear for the skew loop."""
        step_max = self.cfg.steps[loop].step_max
        return step_max >> self.gear_count(loop) if loop == 2 else step_max

    def run_update(self, data: UpdateData):
        cfg = self.cfg
        level = 2 * cfg.qual_level
        P, R, n_used, M, C, bsum, bsq, blocks = span_statistics(
            data, self.offset, self.gain, self.skew, level, cfg.saturate_tap)
        SP, SR, SM = sum(P), sum(R), sum(M)
        W = cfg.log_windows

        # Update-level tests
        reasons = [LEARNED, LEARNED, LEARNED]
        for loop in range(3):
            if not cfg.loop_enable[loop]:
                reasons[loop] = DISABLED
        clipping = data.clip_windows > (1 << W) >> cfg.clip_shift
        word = WordStats(P, R, M) if cfg.arith == "word" else None
        if word:
            low_power = word.low_power(W, cfg.power_floor) if n_used else True
            offset_tone = word.offset_test(C, self.offset) if C else False
            if cfg.conc_detector and C and blocks == BLOCKS_MAX:
                offset_tone |= word.concentration_test(bsum, bsq, W, cfg.conc_shift)
            spread = word.spread(cfg.spread_shift)
            nyquist = word.shift(word.SP + word.SR, -cfg.nyquist_shift) < word.SP
            near_dc = word.shift(word.SP - word.SR, -cfg.dc_shift) < word.SP
        else:
            low_power = (SP >> (W + 4)) < cfg.power_floor if n_used else True
            # Implied lane offset o + 2 (16 M - SM) / C against the limit, without a divide
            offset_tone = any(abs(C * o + 2 * (16 * m - SM)) > C * OFFSET_TEST_LIMIT
                              for o, m in zip(self.offset, M)) if C else False
            if cfg.conc_detector and C:
                if blocks == BLOCKS_MAX:
                    variance = (bsq >> 10) - (bsum >> 10) ** 2
                    pair = (P[0] + P[1] - 2 * R[0]) >> W
                    offset_tone |= 4 * variance > (pair >> cfg.conc_shift)
            spread_limit = SP >> cfg.spread_shift
            spread = max(abs(16 * p - SP) for p in P) > spread_limit or \
                max(abs(16 * r - SR) for r in R) > spread_limit
            nyquist = (SP + SR) << cfg.nyquist_shift < SP
            near_dc = (SP - SR) << cfg.dc_shift < SP
        spread &= cfg.spread_test

        def first_reason(loop, tests):
            if reasons[loop] != LEARNED:
                return
            for code, hit in tests:
                if hit:
                    reasons[loop] = code
                    return

        first_reason(0, [(CLIPPING, clipping), (OFFSET_TONE, offset_tone)])
        first_reason(1, [(CLIPPING, clipping), (LOW_POWER, low_power), (SPREAD, spread)])
        first_reason(2, [(CLIPPING, clipping), (LOW_POWER, low_power), (SPREAD, spread),
                         (NYQUIST, nyquist), (NEAR_DC, near_dc)])

        errors = [None, None, None]
        if word:
            if cfg.joint or cfg.gain_stat != "plain" or cfg.skew_stat != "gaincomp":
                raise ValueError("the word arithmetic has the plain gain and gaincomp skew forms")
            errors = [word.offset_errors(C), word.gain_errors(), word.skew_errors()]
        else:
            if reasons[0] == LEARNED:
                errors[0] = [asr(16 * m - SM, lead(C) - 1) for m in M]
            if cfg.joint and (reasons[1] == LEARNED or reasons[2] == LEARNED):
                gain_ref, skew_ref = least_squares_errors(P, R, cfg.joint == "ls_cancel")
                errors[1], errors[2] = gain_ref, skew_ref
            else:
                if reasons[1] == LEARNED:
                    errors[1] = self.gain_error(P, R, SP, SR)
                if reasons[2] == LEARNED:
                    errors[2] = self.skew_error(P, R, SP, SR)

        vectors = [self.offset, self.gain, self.skew]
        steps_taken = [0, 0, 0]
        for loop in range(3):
            state = self.loops[loop]
            state.reason = reasons[loop]
            state.learned = reasons[loop] == LEARNED
            if not state.learned:
                continue
            step_cfg = cfg.steps[loop]
            shift = self.shift(loop)
            limit = self.step_limit(loop)
            raw = []
            for lane in range(LANES):
                s = min(max(errors[loop][lane], -ERROR_LIMIT), ERROR_LIMIT - 1)
                if cfg.dither:
                    self.dither = dither_next(self.dither)
                    s += asr(self.dither, 16 - shift)
                s >>= shift
                s = min(max(s, -limit), limit)
                if step_cfg.leak_shift:
                    s -= vectors[loop][lane] >> step_cfg.leak_shift
                raw.append(s)
            exact = cfg.offset_zero_sum or loop != 0
            new = commit_vector(vectors[loop], raw, RANGES[loop], exact, self.update_count % LANES)
            largest = max(abs(v) for v in raw)
            steps_taken[loop] = largest
            lo, hi = RANGES[loop]
            state.clamped = any(v in (lo, hi) for v in new)
            vectors[loop][:] = new
            state.updates = min(state.updates + 1, 255)
            state.last_step = min(largest, 0xFFFF)
            state.gear += 1

            if largest < cfg.conv_threshold:
                state.conv_run += 1
            else:
                state.conv_run = 0
            state.converged = state.conv_run >= cfg.conv_count
            if largest > cfg.div_threshold or state.clamped:
                state.div_run += 1
            else:
                state.div_run = 0
            state.diverged = state.div_run >= cfg.div_count
        self.update_count += 1
        self.log.append(dict(reasons=list(reasons), steps=steps_taken,
                             shifts=[self.shift(k) for k in range(3)]))
        return reasons

    # Statistics of the gain and skew loops

    def mantissas(self, SP, SR):
        E = max(0, SP.bit_length() - 25)
        mP = SP >> E
        mR = max(min(SR >> E, (1 << 26) - 1), -(1 << 26))
        return E, mP, mR

    def gain_error(self, P, R, SP, SR):
        cfg = self.cfg
        E, mP, mR = self.mantissas(SP, SR)
        # The annihilating form divides by cos w, so it falls back near fs/4
        if cfg.gain_stat != "annih" or abs(mR) < (mP >> 3):
            shift = lead(SP) - 15
            return [asr(SP - 16 * p, shift) for p in P]
        A = [mP * r for r in R]
        B = [mR * p for p in P]

        # Second differences at lanes 1..15, where R[15] reaches lane 0 of word n+1
        D = [0] * LANES
        for l in range(1, LANES):
            D[l] = D[l - 1] - (2 * B[l] - A[l - 1] - A[l])
        mean = sum(D) >> 4
        D = [d - mean for d in D]
        H = [0] * LANES
        for l in range(1, LANES):
            H[l] = H[l - 1] + D[l - 1]
        mean = sum(H) >> 4
        e = [h - mean for h in H]
        if mR > 0:
            e = [-v for v in e]
        shift = lead(abs(mP * mR)) + E - 20
        return [asr(v, shift) for v in e]

    def skew_error(self, P, R, SP, SR):
        cfg = self.cfg
        E, mP, mR = self.mantissas(SP, SR)
        if cfg.skew_stat == "plain":
            q = [16 * r - SR for r in R[:15]]
            scale = 1
        elif cfg.skew_stat == "gaincomp":
            q = [2 * mP * R[l] - mR * (P[l] + P[l + 1]) for l in range(15)]
            scale = mP
        else:
            # rho R_l - (P_l + P_l+1) / 2 on the fifteen pairs inside the word
            full = [2 * mR * R[l] - mP * (P[l] + P[l + 1]) for l in range(15)]
            mean = (sum(full) * 4369) >> 16
            q = [v - mean for v in full]
            scale = mP
        p = [0] * LANES
        for l in range(15):
            p[l + 1] = p[l] + q[l]
        mean = sum(p) >> 4
        e = [-(v - mean) for v in p]
        if cfg.skew_stat == "plain":
            # 16 R_l - SR ~ -16 S w sin w dd; normalise by 16 D = 16 (SP - SR) / 16
            shift = lead(SP - SR) - 20 + 4 - 4
            return [asr(v, shift + 4) for v in e]
        if cfg.skew_stat == "cancel":
            if mR < 0:
                e = [-v for v in e]
            shift = lead(abs(mR) * (mP - mR)) + E - 20
            return [asr(v, shift) for v in e]
        shift = lead(mP * (mP - mR)) + E - 20
        return [asr(v, shift) for v in e]


# Double-precision least-squares references for a single tone


def tone_statistics(x, w, amplitude=1.0, phase_sum=0j, windows=2.0):
    """Window statistics of a tone with relative gains x[:16] and delays x[16:] (Ts)."""
    g = np.append(x[:LANES], x[0])
    t = np.append(x[LANES:], x[LANES])
    phase = w * (np.arange(LANES + 1) + t)
    amp = amplitude * (1 + g)

    def product(a, b):
        return amp[a] * amp[b] * (windows * np.cos(phase[b] - phase[a])
                                  + (phase_sum * np.exp(1j * (phase[a] + phase[b]))).real) / 2

    return np.array([product(l, l) for l in range(LANES)]
                    + [product(l, l + 1) for l in range(LANES)])


def least_squares_errors(P, R, cancel: bool):
    """Loop errors from the exact first-order inverse of the tone statistics.

    The statistics are normalised to a mean lane power of one. Tone amplitude
    and frequency are nuisance parameters; with cancel the two window-phase
    components are nuisance parameters as well, and the minimum-norm solution
    leaves the directions they hide at zero.
    """
    stats = np.array(P + R, dtype=np.float64) / (sum(P) / LANES)
    w = float(np.arccos(np.clip(sum(R) / sum(P), -1.0, 1.0)))
    zero = np.zeros(2 * LANES)
    base = tone_statistics(zero, w)
    step = 1e-6
    columns = []
    basis = np.linalg.svd(np.ones((1, LANES)))[2][1:].T
    for k in range(LANES - 1):
        for part in (0, 1):
            d = np.zeros(2 * LANES)
            d[part * LANES:(part + 1) * LANES] = basis[:, k] * step
            columns.append((tone_statistics(d, w) - tone_statistics(-d, w)) / (2 * step))
    columns.append((tone_statistics(zero, w, amplitude=1 + step)
                    - tone_statistics(zero, w, amplitude=1 - step)) / (2 * step))
    columns.append((tone_statistics(zero, w + step) - tone_statistics(zero, w - step)) / (2 * step))
    if cancel:
        columns.append(tone_statistics(zero, w, phase_sum=1.0, windows=0.0))
        columns.append(tone_statistics(zero, w, phase_sum=1j, windows=0.0))
    jacobian = np.column_stack(columns)
    solution = np.linalg.lstsq(jacobian, stats - base, rcond=None)[0]
    coords = solution[:2 * (LANES - 1)]
    gain = basis @ coords[0::2]
    delay = basis @ coords[1::2]
    k = diff_gain(w / (2 * np.pi))
    gain_errors = [int(np.rint(-v * 65536)) for v in gain]
    skew_errors = [int(np.rint(v * 2 ** 18 / k)) for v in delay]
    return gain_errors, skew_errors


# Figures of merit


def diff_gain(freq_fs: float) -> float:
    w = 2 * np.pi * freq_fs
    j = np.arange(1, 9)
    return 2 * np.sum(DIFF_TAPS * np.sin(w * j)) / (256.0 * w)


def residuals(cal: Calibrator, mismatch: converter.Mismatch, freq_fs: float | None):
    ga = np.array(cal.gain, dtype=np.int64) >> 1
    ta = np.array(cal.skew, dtype=np.int64) >> 2
    gain = (1 + mismatch.gain) * (1 + ga / 32768.0)
    gain = gain / gain.mean() - 1
    k = diff_gain(freq_fs) if freq_fs else 1.0
    skew = mismatch.skew_ts - ta * 2.0 ** -16 * k
    skew = skew - skew.mean()
    offset = mismatch.offset_lsb * (1 + ga / 32768.0) - np.array(cal.offset) / 64.0
    offset = offset - offset.mean()
    return offset, gain, skew


def offset_spur_dbfs(offset: np.ndarray) -> float:
    spectrum = np.fft.fft(offset) / LANES
    amp = 2 * np.abs(spectrum[1:8])
    amp = np.append(amp, np.abs(spectrum[8]))
    return float(20 * np.log10(max(amp.max(), 1e-12) / converter.FULL_SCALE))


def image_components(gain, skew, freq_fs):
    w = 2 * np.pi * freq_fs
    err = gain + 1j * w * skew
    c_pos = np.fft.fft(err) / LANES
    c_neg = np.fft.fft(np.conj(err)) / LANES
    comps = {}
    for k in range(1, LANES):
        for nu, value in ((freq_fs + k / 16, 0.5 * c_pos[k]), (-freq_fs + k / 16, 0.5 * c_neg[k])):
            nu = nu % 1.0
            if nu <= 0.5 + 1e-12:
                key = round(nu, 9)
                comps[key] = comps.get(key, 0) + value
    return comps


def image_spur_dbfs(gain, skew, freq_fs, level_dbfs):
    comps = image_components(gain, skew, freq_fs)
    amp = max(2 * abs(v) for v in comps.values())
    return float(level_dbfs + 20 * np.log10(max(amp, 1e-15)))


def noise_spurs_dbfs(offset, gain, skew, band, level_dbfs, points=64):
    """Image and offset figures of a noise case, judged as in the sweep.

    The band is taken as flat, with its power spread evenly over `points`
    frequencies, and the lane error to first order is g + j w t.
    """
    freqs = np.linspace(band[0], band[1], points)
    power = (converter.FULL_SCALE ** 2 / 2.0) * 10.0 ** (level_dbfs / 10.0)
    amplitudes = np.full(points, np.sqrt(power / points / 2.0))
    images, offsets = spurs.noise_case_spurs(
        freqs, amplitudes, lambda f: gain[None, :] + 2j * np.pi * np.asarray(f)[:, None] * skew,
        offset)
    return max(images), max(offsets)


def correct_stream(data: np.ndarray, offset, gain, skew) -> np.ndarray:
    """Full correction path on consecutive words, output y in 1/4 LSB."""
    x = data.astype(np.int32)
    ga = (np.asarray(gain, dtype=np.int32) >> 1)[None, :]
    ta = (np.asarray(skew, dtype=np.int32) >> 2)[None, :]
    o = np.asarray(offset, dtype=np.int32)[None, :]
    u = ((x * (32768 + ga)) >> 9) - o
    r = (u >> 9).reshape(-1)
    d = np.zeros_like(r)
    for j, h in enumerate(DIFF_TAPS, start=1):
        d[8:-8] += h * (r[8 + j:r.size - 8 + j] - r[8 - j:r.size - 8 - j])
    dr = ((d + 256) >> 9).reshape(x.shape)
    a = u * 64 - ta * dr + 512
    return np.clip(a >> 10, -8192, 8191)


def preload(cal: Calibrator, mismatch: converter.Mismatch):
    """Coefficients that cancel the mismatch, as a foreground calibration would leave them."""
    gain = 1.0 / (1.0 + mismatch.gain)
    gain = gain / gain.mean() - 1.0
    cal.gain = [int(v) for v in np.clip(np.rint(gain * 65536), *GAIN_RANGE)]
    cal.offset = [int(v) for v in np.rint((mismatch.offset_lsb - mismatch.offset_lsb.mean()) * 64)]
    skew = (mismatch.skew_ts - mismatch.skew_ts.mean()) * 2 ** 18 / diff_gain(0.1)
    cal.skew = [int(v) for v in np.clip(np.rint(skew), *SKEW_RANGE)]
    for loop in cal.loops:
        loop.gear = 64


def run(case: Case, cfg: Config, updates_data):
    cal = Calibrator(cfg)
    if case.preload:
        preload(cal, case.mismatch)
    rows = []
    for index, data in enumerate(updates_data):
        reasons = cal.run_update(data)
        offset, gain, skew = residuals(cal, data.mismatch, case.freq_fs)
        row = dict(update=index + 1, reasons=reasons, offset_dbfs=offset_spur_dbfs(offset),
                   steps=list(cal.log[-1]["steps"]), shifts=list(cal.log[-1]["shifts"]))
        if case.freq_fs is not None:
            row["image_dbfs"] = image_spur_dbfs(gain, skew, case.freq_fs, case.level_dbfs)
            # The image of each loop's residual alone
            row["image_gain_dbfs"] = image_spur_dbfs(gain, 0 * skew, case.freq_fs, case.level_dbfs)
            row["image_skew_dbfs"] = image_spur_dbfs(0 * gain, skew, case.freq_fs, case.level_dbfs)
        else:
            row["image_dbfs"], row["offset_dbfs"] = noise_spurs_dbfs(
                offset, gain, skew, case.noise_band, case.level_dbfs)
        row["gain_rms"] = float(np.std(gain))
        row["skew_rms_ts"] = float(np.std(skew))
        row["offset_rms"] = float(np.std(offset))
        rows.append(row)
    return cal, rows
