// Capture and calibration statistics, stepped per input word

#include "tic_stats_model.h"

#include <algorithm>

#include "tic_arith.h"

namespace tic {

namespace {

constexpr uint32_t kCandidateMask = 0x1Fu;
constexpr int32_t kRawMin = -2048;
constexpr int32_t kRawMax = 2047;
constexpr uint32_t kLogWindowsMin = 12;
constexpr uint32_t kLogWindowsMax = 16;

// Cycles from the last possible port use of the engine to the last cycle in
// which a STAT_P or STAT_R read may still be held for it
constexpr uint64_t kPortReadMargin = 3;

uint32_t field(uint64_t value, int bits) {
  return static_cast<uint32_t>(value & ((uint64_t{1} << bits) - 1u));
}

}  // namespace

uint32_t capture_lfsr_step(uint32_t state) {
  const uint32_t feedback = ((state >> 22) ^ (state >> 17)) & 1u;
  return ((state << 1) | feedback) & ((1u << kCaptureLfsrBits) - 1u);
}

int32_t tap_sample(int32_t y) {
  return std::max(static_cast<int32_t>(shift_right(y, 1)), -kTapLimit);
}

int32_t window_level(uint32_t qual_level) {
  return std::min(static_cast<int32_t>(2 * (qual_level & 0xFFFu)), kTapLimit);
}

int32_t level_saturate(int32_t s, int32_t level) {
  return std::clamp(s, -level, level);
}

void add_window(StatSums& sums, const WindowSamples& v) {
  for (int lane = 0; lane < kLanes; ++lane) {
    const int64_t own = v[lane];
    sums.power[lane] += static_cast<uint64_t>(own * own);
    sums.pair[lane] += own * v[lane + 1];
  }
  ++sums.windows;
}

bool stat_register(const StatSums& sums, uint32_t offset, uint32_t* value) {
  // P and R of lane k, four words per lane
  if (offset >= kStatPairBase && offset < kStatLaneSumBase) {
    const uint32_t index = (offset - kStatPairBase) / 4u;
    const int lane = static_cast<int>(index / 4u);
    const uint64_t power = sums.power[lane];
    const int64_t pair = sums.pair[lane];
    switch (index % 4u) {
      case 0:
        *value = static_cast<uint32_t>(power);
        break;
      case 1:
        *value = field(power >> 32, kPowerBits - 32);
        break;
      case 2:
        *value = static_cast<uint32_t>(pair);
        break;
      default:
        *value = static_cast<uint32_t>(
            static_cast<int32_t>(shift_right(pair, 32)));
        break;
    }
    return true;
  }

  if (offset >= kStatLaneSumBase && offset < kStatCount) {
    const int lane = static_cast<int>((offset - kStatLaneSumBase) / 4u);
    *value = static_cast<uint32_t>(static_cast<int32_t>(sums.lane_sum[lane]));
    return true;
  }

  switch (offset) {
    case kStatCount:
      *value = field(sums.count, 19);
      return true;
    case kStatClip:
      *value = field(sums.clip, 17);
      return true;
    case kStatConcBlocks:
      *value = field(sums.blocks, 11);
      return true;
    case kStatConcSum:
      *value = static_cast<uint32_t>(static_cast<int32_t>(sums.block_sum));
      return true;
    case kStatConcSquareLow:
      *value = static_cast<uint32_t>(sums.block_square);
      return true;
    case kStatConcSquareHigh:
      *value = field(sums.block_square >> 32, kConcSquareBits - 32);
      return true;
    default:
      return false;
  }
}

uint32_t stat_defined_bits(uint32_t offset) {
  if (offset >= kStatPairBase && offset < kStatLaneSumBase) {
    return (offset & 0xCu) == 0x4u ? 0xFFu : 0xFFFFFFFFu;
  }
  switch (offset) {
    case kStatCount:
      return 0x7FFFFu;
    case kStatClip:
      return 0x1FFFFu;
    case kStatConcBlocks:
      return 0x7FFu;
    case kStatConcSquareHigh:
      return 0xFu;
    default:
      return 0xFFFFFFFFu;
  }
}

void Statistics::reset() { *this = Statistics{}; }

bool Statistics::maps(uint32_t offset) const {
  uint32_t value = 0;
  return stat_register(sums_, offset, &value);
}

uint32_t Statistics::read(uint32_t offset) const {
  uint32_t value = 0;
  if (offset == kWindowCountOffset) return sums_.windows;
  stat_register(sums_, offset, &value);
  return value;
}

Statistics::Group Statistics::group_of(uint32_t offset) {
  if (offset >= kStatLaneSumBase && offset <= kStatCount) return kLaneSums;
  if (offset >= kStatConcBlocks && offset <= kStatConcSquareHigh) return kConc;
  return kWindows;
}

bool Statistics::exact(uint32_t offset, uint64_t since) const {
  const Group group = group_of(offset);
  if (group == kLaneSums) return true;
  return certain_from_[group] <= since;
}

bool Statistics::port_may_be_busy(uint64_t cycle) const {
  if (port_used_ && cycle <= port_busy_until_ + kPortReadMargin) return true;

  // A candidate of this cycle or just before it, not yet taken in
  return collecting_ && next_candidate_ <= cycle && next_candidate_ <= stop_word_;
}

bool Statistics::qualified(uint64_t n) const {
  return word(n - 1).good && word(n).good && word(n + 1).good;
}

void Statistics::sample_inputs(uint64_t cycle, const Inputs& inputs) {
  // Receive window and AGC hold-offs, counted in words from the edge. Each
  // takes its field in the cycle of the edge or strobe, and one that began
  // earlier still runs to its own end.
  if (inputs.rx_window && !rx_before_) {
    rx_left_ = std::max(rx_left_, inputs.config.rx_holdoff);
  }
  const bool rx_held = rx_left_ > 0;
  if (rx_held) --rx_left_;
  rx_before_ = inputs.rx_window;

  if (inputs.agc_step) agc_left_ = std::max(agc_left_, inputs.config.agc_holdoff);
  const bool agc_held = agc_left_ > 0;
  if (agc_held) --agc_left_;

  WordInfo& info = word(cycle);
  info = WordInfo{};
  info.good = inputs.adc_valid && inputs.rx_window && !rx_held && !agc_held;
  for (int lane = 0; lane < kLanes && inputs.adc_valid; ++lane) {
    const int32_t x =
        sign_extend(static_cast<uint32_t>(inputs.adc[lane]), kSampleBits);
    if (x == kRawMin || x == kRawMax) info.clip = true;
  }

  // The tap of this cycle belongs to the word presented six cycles ago
  if (cycle >= 6) {
    WordInfo& tapped = word(cycle - 6);
    for (int lane = 0; lane < kLanes; ++lane) {
      tapped.tap[lane] = tap_sample(inputs.out[lane]);
    }
  }
}

// Word n once its tap, the tap of n+1 and the flags of n-1..n+2 are known
void Statistics::process_word(uint64_t n) {
  if (!collecting_ || n < first_candidate_) return;

  // Nothing after the last word of an accumulation cut short by leaving TRACK
  if (n > stop_word_) {
    collecting_ = false;
    return;
  }
  const WordInfo& info = word(n);
  const bool kept_word = qualified(n);

  // Lane means over the first 2^18 qualified words
  if (kept_word && sums_.count < kLaneSumWords) {
    for (int lane = 0; lane < kLanes; ++lane) {
      sums_.lane_sum[lane] += info.tap[lane];
    }
    ++sums_.count;
    lane_sums_word_ = n;
  }

  // Concentration detector over the first 2^16 qualified words
  if (kept_word && conc_words_ < kConcWords) {
    block_acc_ += info.tap[0] - info.tap[1];
    ++conc_words_;
    if (conc_words_ % kConcBlockWords == 0) {
      const int64_t average = shift_right(block_acc_, kConcBlockShift);
      sums_.block_sum += average;
      sums_.block_square += static_cast<uint64_t>(average * average);
      ++sums_.blocks;
      block_acc_ = 0;
      settle(kConc, n + kConcDelay);
    }
  }

  if (n != next_candidate_) return;

  // Every candidate steps the schedule, kept or not
  for (int step = 0; step < kCandidateSteps; ++step) {
    lfsr_ = capture_lfsr_step(lfsr_);
  }
  last_candidate_ = n;
  next_candidate_ = n + kWindowSpacingMin + (lfsr_ & kCandidateMask);
  ++candidates_;
  if (!kept_word || !qualified(n + 1)) return;

  WindowSamples v{};
  for (int lane = 0; lane < kLanes; ++lane) {
    v[lane] = level_saturate(info.tap[lane], level_);
  }
  v[kLanes] = level_saturate(word(n + 1).tap[0], level_);
  if (sums_.windows > 0 && n - last_window_ == kWindowSpacingMin) {
    ++tight_pairs_;
  }
  add_window(sums_, v);
  if (info.clip || word(n + 1).clip) ++sums_.clip;
  last_window_ = n;
  settle(kWindows, n + kWindowDelay);

  // The last window starts the loop update, unless TRACK was left
  if (sums_.windows == target_windows_) {
    collecting_ = false;
    if (stop_word_ == kNoStop) {
      ended_ = true;
      commit_cycle_ = n + kLoopCommitDelay;
      port_busy_until_ = std::max(port_busy_until_, commit_cycle_);
    }
  }
}

void Statistics::settle(Group group, uint64_t from) {
  certain_from_[group] = std::max(certain_from_[group], from);
}

void Statistics::clear(uint64_t visible) {
  sums_ = StatSums{};
  block_acc_ = 0;
  conc_words_ = 0;
  certain_from_.fill(visible);
}

// LOG_WINDOWS and QUAL_LEVEL are taken as they stand in the start cycle
void Statistics::start(uint64_t cycle, const Config& config) {
  clear(cycle + 1);

  collecting_ = true;
  ended_ = false;
  stop_word_ = kNoStop;
  first_candidate_ = cycle + 2;
  next_candidate_ = first_candidate_;
  const uint32_t log_windows =
      std::clamp<uint32_t>(config.log_windows, kLogWindowsMin, kLogWindowsMax);
  target_windows_ = 1u << log_windows;
  level_ = window_level(config.qual_level);
  ++accumulations_;
}

void Statistics::clock(uint64_t cycle, const Inputs& inputs) {
  sample_inputs(cycle, inputs);
  if (cycle >= 7) process_word(cycle - 7);

  // Soft reset: calibration state cleared, LFSR reloaded, and the receive
  // window taken as low in this cycle. A running AGC hold-off goes on.
  if (inputs.soft_reset) {
    clear(cycle + 1);
    collecting_ = false;
    ended_ = false;
    stop_word_ = kNoStop;
    lfsr_ = kCaptureSeed;
    rx_before_ = false;
  }

  // The loop commit, in the first cycle from n_last + 8192 in which
  // STATUS.SNAP_LOCK reads 0
  const bool loop_commit = loop_commit_due(cycle, inputs.snap_lock || inputs.program_late);
  loop_committed_ = loop_commit;
  if (loop_commit) ended_ = false;
  if (ended_ && inputs.program_late) port_busy_until_ = std::max(port_busy_until_, cycle + 1);

  started_ = inputs.track_next && (!inputs.track || inputs.soft_reset || loop_commit);
  if (started_) {
    start(cycle, inputs.config);
  } else if (inputs.track && !inputs.track_next) {
    // Leaving TRACK: this word is the last of the accumulation. The mode
    // cannot change while an update is busy, so an accumulation that ended
    // less than 48 cycles before gets no update.
    if (collecting_) stop_word_ = cycle;
    ended_ = false;
  }

  // A window at the next candidate may hold the lane RAM port from the
  // candidate's cycle until its products are in the RAM
  if (collecting_ && next_candidate_ == cycle + 1 && next_candidate_ <= stop_word_) {
    port_busy_until_ = std::max(port_busy_until_, next_candidate_ + kWindowDelay - 1);
    port_used_ = true;
  }
}

}  // namespace tic
