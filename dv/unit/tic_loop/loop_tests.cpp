#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <memory>

#include "loop_bench.h"

namespace loopunit {

namespace {

constexpr double kPi = 3.14159265358979323846;

// A synthetic input as the statistics would see it: a tone and band noise
// on sixteen lanes with their own gain, delay and offset, all in tap units
struct Signal {
  double amplitude = 0.0;
  double frequency = 0.1;  // cycles per sample
  double noise = 0.0;      // rms
  double noise_correlation = 0.0;
  std::array<double, kLanes> gain{};    // relative
  std::array<double, kLanes> delay{};   // samples
  std::array<double, kLanes> offset{};  // tap units
  double phase_noise = 0.0;  // window-phase term relative to the power
  double concentration = 1.0 / 64;  // share of the lane difference in the block averages
  std::array<double, kLanes> lane_pattern{};  // lane means of a tone on k fs/16
};

int64_t clamp_round(double value, int64_t low, int64_t high) {
  if (!(value == value)) return 0;
  if (value <= static_cast<double>(low)) return low;
  if (value >= static_cast<double>(high)) return high;
  return std::llround(value);
}

Signal random_signal(Bench& bench, double amplitude, double frequency) {
  Signal s;
  s.amplitude = amplitude;
  s.frequency = frequency;
  const double gain_spread = bench.chance(0.5) ? 0.01 : bench.real(0.0, 0.05);
  const double delay_spread = bench.chance(0.5) ? 0.005 : bench.real(0.0, 0.02);
  const double offset_spread = bench.chance(0.5) ? 20.0 : bench.real(0.0, 120.0);
  for (int lane = 0; lane < kLanes; ++lane) {
    s.gain[lane] = bench.real(-gain_spread, gain_spread);
    s.delay[lane] = bench.real(-delay_spread, delay_spread);
    s.offset[lane] = bench.real(-offset_spread, offset_spread);
  }
  s.noise = bench.chance(0.5) ? bench.real(0.0, 8.0) : bench.real(0.0, 300.0);
  s.noise_correlation = bench.real(-0.5, 0.9);
  s.phase_noise = bench.real(0.0, 4.0);
  s.concentration = bench.real(0.0, 1.0 / 32);
  return s;
}

// Sums of N = 2^W windows and C lane-sum words from the expected products,
// with the window-phase term of an accumulation added at random
StatSums signal_sums(Bench& bench, const Signal& s, uint32_t log_windows, uint32_t count) {
  StatSums sums;
  const double windows = std::ldexp(1.0, static_cast<int>(log_windows));
  const double power_max = windows * kTapLimit * kTapLimit;
  const double phase_scale = s.phase_noise / std::sqrt(windows);

  std::array<double, kLanes> amplitude{}, power{};
  for (int lane = 0; lane < kLanes; ++lane) {
    amplitude[lane] = s.amplitude * (1.0 + s.gain[lane]);
    power[lane] = amplitude[lane] * amplitude[lane] / 2 + s.noise * s.noise + s.offset[lane] * s.offset[lane];
  }
  for (int lane = 0; lane < kLanes; ++lane) {
    const int next = (lane + 1) % kLanes;
    const double spacing = 1.0 + s.delay[next] - s.delay[lane];
    const double pair = amplitude[lane] * amplitude[next] / 2 * std::cos(2 * kPi * s.frequency * spacing) +
                        s.noise * s.noise * s.noise_correlation + s.offset[lane] * s.offset[next];
    const double p = windows * power[lane] * (1.0 + phase_scale * bench.normal());
    sums.power[lane] = static_cast<uint64_t>(clamp_round(p, 0, static_cast<int64_t>(power_max)));
    const double r = windows * (pair + power[lane] * phase_scale * bench.normal());
    sums.pair[lane] = clamp_round(r, -static_cast<int64_t>(power_max), static_cast<int64_t>(power_max));
  }
  // A pair never exceeds the geometric mean of its two powers
  for (int lane = 0; lane < kLanes; ++lane) {
    const int next = (lane + 1) % kLanes;
    const double bound = std::sqrt(static_cast<double>(sums.power[lane]) * static_cast<double>(sums.power[next]));
    const auto limit = static_cast<int64_t>(bound);
    sums.pair[lane] = std::max(-limit, std::min(limit, sums.pair[lane]));
  }

  sums.count = count;
  const double words = count;
  for (int lane = 0; lane < kLanes; ++lane) {
    const double spread = std::sqrt(words) * (s.noise + s.amplitude * 0.05);
    const double mean = words * (s.offset[lane] + s.lane_pattern[lane]) + spread * bench.normal();
    const auto limit = static_cast<int64_t>(count) * kTapLimit;
    sums.lane_sum[lane] = clamp_round(mean, -limit, limit);
  }

  sums.blocks = std::min<uint32_t>(kBlocksMax, count / 64);
  const double difference = std::max(0.0, (static_cast<double>(sums.power[0]) + static_cast<double>(sums.power[1]) -
                                           2.0 * static_cast<double>(sums.pair[0])) / windows);
  const double block_mean = (s.offset[0] - s.offset[1] + s.lane_pattern[0] - s.lane_pattern[1]) / 2;
  const double variance = s.concentration * difference / 4;
  const double blocks = sums.blocks;
  sums.block_sum = clamp_round(blocks * block_mean, -(blocks * kTapLimit), blocks * kTapLimit);
  sums.block_square = static_cast<uint64_t>(clamp_round(
      blocks * (block_mean * block_mean + variance), 0, static_cast<int64_t>(blocks * kTapLimit * kTapLimit)));
  const double mean_square = blocks > 0 ? static_cast<double>(sums.block_sum) * static_cast<double>(sums.block_sum) / blocks : 0.0;
  sums.block_square = std::max<uint64_t>(sums.block_square, static_cast<uint64_t>(std::ceil(mean_square)));
  sums.windows = static_cast<uint32_t>(windows);
  return sums;
}

uint32_t random_count(Bench& bench) {
  if (bench.chance(0.5)) return kCountMax;
  if (bench.chance(0.05)) return static_cast<uint32_t>(bench.uniform(1, 200));
  return static_cast<uint32_t>(bench.uniform(kCountMax / 4, kCountMax));
}

// Configuration around the reset values, with every field also at its ends
LoopConfig random_config(Bench& bench) {
  auto pick = [&bench](uint32_t usual, uint32_t top, double keep) -> uint32_t {
    const double draw = bench.real(0.0, 1.0);
    if (draw < keep) return usual;
    if (draw < keep + 0.05) return 0;
    if (draw < keep + 0.1) return top;
    return static_cast<uint32_t>(bench.uniform(0, top));
  };
  LoopConfig c;
  c.loop_enable = bench.chance(0.85) ? 7u : static_cast<uint32_t>(bench.uniform(0, 7));
  for (int loop = 0; loop < kLoops; ++loop) {
    LoopConfig::Step& step = c.step[loop];
    step.shift_start = bench.chance(0.75) ? static_cast<uint32_t>(bench.uniform(0, 8))
                                          : static_cast<uint32_t>(bench.uniform(0, 31));
    const double draw = bench.real(0.0, 1.0);
    step.shift_final = draw < 0.7   ? static_cast<uint32_t>(bench.uniform(3, 10))
                       : draw < 0.85 ? static_cast<uint32_t>(bench.uniform(17, 31))
                                     : static_cast<uint32_t>(bench.uniform(0, 31));
    const double gear = bench.real(0.0, 1.0);
    step.gear_updates = gear < 0.15   ? 0u
                        : gear < 0.2  ? 255u
                        : gear < 0.85 ? static_cast<uint32_t>(bench.uniform(1, 8))
                                      : static_cast<uint32_t>(bench.uniform(0, 255));
    step.leak_shift = bench.chance(0.7) ? 0u : static_cast<uint32_t>(bench.uniform(1, 31));
    step.step_max = pick(1024, 65535, 0.5);
  }
  c.power_floor = pick(4096, 0xFFFFFF, 0.6);
  if (c.power_floor > (1u << 22) && bench.chance(0.8)) c.power_floor = static_cast<uint32_t>(bench.uniform(0, 1 << 16));
  c.clip_shift = pick(2, 31, 0.6);
  c.spread_shift = pick(3, 31, 0.6);
  c.nyquist_shift = pick(6, 31, 0.6);
  c.dc_shift = std::min<uint32_t>(pick(8, 24, 0.6), 24);
  c.conc_shift = pick(2, 31, 0.6);
  c.conv_threshold = pick(64, 65535, 0.5);
  c.conv_count = pick(4, 255, 0.5);
  c.div_threshold = pick(1024, 65535, 0.5);
  c.div_count = pick(8, 255, 0.5);
  c.starve_limit = bench.chance(0.9) ? 8192u : static_cast<uint32_t>(bench.uniform(0, 0xFFFFFF));
  return c;
}

// The default configuration of the register map
LoopConfig reset_config() {
  LoopConfig c;
  c.step[0] = {1, 6, 4, 0, 1024};
  c.step[1] = {1, 7, 4, 0, 1024};
  c.step[2] = {1, 7, 4, 0, 1024};
  return c;
}

CoefSet random_active(Bench& bench) {
  CoefSet set;
  for (int kind = 0; kind < kCoefKinds; ++kind) {
    const auto coef = static_cast<tic::CoefKind>(kind);
    const int bits = tic::coef_bits(coef);
    const int32_t low = -(1 << (bits - 1));
    const int32_t high = (1 << (bits - 1)) - 1;
    const int style = static_cast<int>(bench.uniform(0, 4));
    for (int lane = 0; lane < kLanes; ++lane) {
      int32_t value = 0;
      switch (style) {
        case 0:
          value = 0;
          break;
        case 1:
          value = static_cast<int32_t>(bench.uniform_signed(-16, 16));
          break;
        case 2:
          value = bench.chance(0.5) ? (bench.chance(0.5) ? low : high)
                                    : static_cast<int32_t>(bench.uniform_signed(low, high));
          break;
        case 3:
          if (coef == tic::kSkew) {
            value = static_cast<int32_t>(bench.uniform_signed(-tic::kSkewLimit - 40, tic::kSkewLimit + 40));
          } else {
            value = static_cast<int32_t>(bench.uniform_signed(low / 4, high / 4));
          }
          break;
        default:
          value = static_cast<int32_t>(bench.uniform_signed(low, high));
          break;
      }
      tic::coef_field(set, coef)[lane] = value;
    }
  }
  return set;
}

uint32_t random_log_windows(Bench& bench) {
  return static_cast<uint32_t>(bench.uniform(kLogWindowsMin, kLogWindowsMax));
}

// Statistics of one kind of update
StatSums draw_sums(Bench& bench, const std::string& kind, uint32_t w, const LoopConfig& config) {
  const double windows = std::ldexp(1.0, static_cast<int>(w));
  if (kind == "zero" || kind == "zero_count") {
    StatSums sums;
    sums.count = kind == "zero_count" ? 0 : random_count(bench);
    sums.blocks = std::min<uint32_t>(kBlocksMax, sums.count / 64);
    sums.windows = static_cast<uint32_t>(windows);
    return sums;
  }
  if (kind == "limits") {
    // Every port at the end of its width
    StatSums sums;
    const int style = static_cast<int>(bench.uniform(0, 2));
    for (int lane = 0; lane < kLanes; ++lane) {
      sums.power[lane] = style == 1 ? bench.uniform(0, mask(kPowerBits)) : mask(kPowerBits);
      const int64_t pair_max = static_cast<int64_t>(mask(kPairBits - 1));
      sums.pair[lane] = style == 0 ? pair_max : style == 2 ? -pair_max - 1 : bench.uniform_signed(-pair_max - 1, pair_max);
      const int64_t sum_max = static_cast<int64_t>(mask(kLaneSumBits - 1));
      sums.lane_sum[lane] = bench.chance(0.5) ? (bench.chance(0.5) ? sum_max : -sum_max - 1)
                                              : bench.uniform_signed(-sum_max - 1, sum_max);
    }
    sums.count = static_cast<uint32_t>(bench.chance(0.5) ? mask(kCountBits) : kCountMax);
    sums.clip = static_cast<uint32_t>(bench.chance(0.5) ? 0 : mask(kClipBits));
    sums.blocks = static_cast<uint32_t>(bench.chance(0.5) ? kBlocksMax : mask(kBlockBits));
    sums.block_sum = bench.chance(0.5) ? static_cast<int64_t>(mask(kBlockSumBits - 1)) : -static_cast<int64_t>(mask(kBlockSumBits - 1)) - 1;
    sums.block_square = bench.chance(0.5) ? mask(kBlockSquareBits) : 0;
    sums.windows = static_cast<uint32_t>(windows);
    return sums;
  }

  double amplitude = bench.chance(0.2) ? bench.real(32, 400) : bench.real(400, 4000);
  double frequency = bench.real(0.03, 0.45);
  if (kind == "fullscale") {
    amplitude = bench.chance(0.5) ? 5000.0 : 4095.0;
  } else if (kind == "low") {
    amplitude = bench.real(0.0, 24.0);
  } else if (kind == "nyquist") {
    frequency = bench.real(0.485, 0.5);
  } else if (kind == "dc") {
    frequency = bench.real(0.0, 0.012);
  } else if (kind == "near_fs32") {
    frequency = static_cast<double>(bench.uniform(1, 15)) / 32;
  }
  Signal s = random_signal(bench, amplitude, frequency);
  if (kind == "noise") {
    s.amplitude = 0.0;
    s.noise = bench.real(30.0, 2000.0);
    s.noise_correlation = bench.real(-0.9, 0.9);
  } else if (kind == "fullscale") {
    s.noise = 0.0;
    for (double& offset : s.offset) offset = 0.0;
    s.phase_noise = 0.0;
  } else if (kind == "nyquist" || kind == "dc") {
    s.amplitude = bench.real(1000.0, 4000.0);
    s.noise = bench.real(0.0, 4.0);
    s.phase_noise = bench.real(0.0, 0.5);
    for (int lane = 0; lane < kLanes; ++lane) {
      s.gain[lane] *= 0.2;
      s.delay[lane] *= 0.2;
      s.offset[lane] = bench.real(-4.0, 4.0);
    }
  } else if (kind == "spread" || kind == "near_fs32") {
    s.phase_noise = bench.real(0.2, 0.9) * std::sqrt(windows);
  } else if (kind == "offset_tone") {
    const int k = static_cast<int>(bench.uniform(1, 8));
    const double size = bench.real(30.0, 400.0);
    const double phase = bench.real(0.0, 2 * kPi);
    for (int lane = 0; lane < kLanes; ++lane) s.lane_pattern[lane] = size * std::cos(2 * kPi * k * lane / 16 + phase);
  } else if (kind == "concentration") {
    s.concentration = bench.real(0.3, 1.0);
  } else if (kind == "mismatch") {
    for (int lane = 0; lane < kLanes; ++lane) {
      s.gain[lane] = bench.real(-0.3, 0.3);
      s.delay[lane] = bench.real(-0.3, 0.3);
    }
  }
  uint32_t count = random_count(bench);
  if (kind == "fullscale" || kind == "concentration") count = kCountMax;
  StatSums sums = signal_sums(bench, s, w, count);
  if (kind == "clip") {
    const uint64_t limit = (uint64_t{1} << w) >> std::min<uint32_t>(config.clip_shift, 31);
    sums.clip = static_cast<uint32_t>(bench.uniform(std::min<uint64_t>(limit, uint64_t{1} << w), uint64_t{1} << w));
  } else if (bench.chance(0.2)) {
    sums.clip = static_cast<uint32_t>(bench.uniform(0, 40));
  }
  return sums;
}

Plan make_plan(Bench& bench, const std::string& kind, const LoopConfig& config) {
  Plan plan;
  plan.kind = kind;
  plan.config = config;
  plan.sums = draw_sums(bench, kind, bench.accumulation_log_windows(), config);
  plan.new_active = bench.chance(0.25);
  if (plan.new_active) plan.active = random_active(bench);
  plan.gap = bench.uniform(2, 64);
  plan.config_changes = bench.chance(0.3);
  plan.log_windows_change = bench.chance(0.3);
  return plan;
}

std::string random_kind(Bench& bench) {
  static const std::vector<std::pair<const char*, int>> kinds = {
      {"tone", 45}, {"noise", 12}, {"mismatch", 6}, {"low", 4}, {"clip", 4}, {"spread", 4},
      {"near_fs32", 2}, {"nyquist", 4}, {"dc", 4}, {"offset_tone", 5}, {"concentration", 5},
      {"zero", 2}, {"zero_count", 2}, {"fullscale", 3}};
  int total = 0;
  for (const auto& kind : kinds) total += kind.second;
  int draw = static_cast<int>(bench.uniform(0, total - 1));
  for (const auto& kind : kinds) {
    if (draw < kind.second) return kind.first;
    draw -= kind.second;
  }
  return "tone";
}

void enter_track(Bench& bench) {
  bench.set_next_log_windows(random_log_windows(bench));
  bench.request_track(true);
  for (int i = 0; i < 64 && !bench.accumulating(); ++i) bench.step();
  if (!bench.accumulating()) fail("no accumulation started after TRACK was requested");
}

void report(Bench& bench, double seconds) {
  const Tally& t = bench.tally;
  std::printf("updates: %llu run, %llu committed, %llu discarded, %.0f per second\n",
              static_cast<unsigned long long>(t.updates), static_cast<unsigned long long>(t.commits),
              static_cast<unsigned long long>(t.discarded), seconds > 0 ? t.updates / seconds : 0.0);
  for (int loop = 0; loop < kLoops; ++loop) {
    std::printf("reasons of loop %d:", loop);
    for (int reason = 0; reason < 10; ++reason) {
      std::printf(" %d:%llu", reason, static_cast<unsigned long long>(t.reasons[loop][reason]));
    }
    std::printf("\n");
  }
  std::printf("checked: %llu shadow writes, %llu bank reads (%llu refused), %llu RAM reads, %llu RAM "
              "writes, %llu products\n",
              static_cast<unsigned long long>(t.shadow_writes), static_cast<unsigned long long>(t.bank_reads),
              static_cast<unsigned long long>(t.bank_refused), static_cast<unsigned long long>(t.ram_reads),
              static_cast<unsigned long long>(t.ram_writes), static_cast<unsigned long long>(t.products));
  std::printf("events: %llu converged, %llu diverged, %llu starved; %llu clamped, %llu lock waits, %llu "
              "soft resets (%llu in the commit cycle), %llu restores, %llu TRACK exits\n",
              static_cast<unsigned long long>(t.converged_events),
              static_cast<unsigned long long>(t.diverged_events),
              static_cast<unsigned long long>(t.starved_events), static_cast<unsigned long long>(t.clamped),
              static_cast<unsigned long long>(t.lock_waits), static_cast<unsigned long long>(t.soft_resets),
              static_cast<unsigned long long>(t.commit_soft_resets), static_cast<unsigned long long>(t.restores),
              static_cast<unsigned long long>(t.track_exits));
  std::printf("reached: UPDATES at 255 %llu, step above 65535 %llu, convergence run at 255 %llu, divergence "
              "run at 255 %llu, SHIFT above 16 %llu, GEAR_UPDATES 0 %llu, leakage %llu\n",
              static_cast<unsigned long long>(t.updates_saturated),
              static_cast<unsigned long long>(t.last_step_saturated),
              static_cast<unsigned long long>(t.conv_count_255), static_cast<unsigned long long>(t.div_count_255),
              static_cast<unsigned long long>(t.big_shift), static_cast<unsigned long long>(t.gear_zero),
              static_cast<unsigned long long>(t.leak));
}

// Concentration test near its threshold
//
// The placement follows the specification's formula on its own, and the
// model then decides every case. V stays within kConcMargin steps of the
// threshold, and bq within the range that keeps h.

constexpr int kConcMargin = 3;
constexpr int64_t kConcMantissaLow = int64_t{1} << 16;
constexpr int64_t kConcMantissaHigh = int64_t{1} << 18;

int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t{1} << -shift);
  return value >= 0 ? value >> shift : -((-value - 1) >> shift) - 1;
}

int bit_count(uint64_t value) {
  int count = 0;
  for (; value != 0; value >>= 1) ++count;
  return count;
}

uint64_t magnitude(int64_t value) { return static_cast<uint64_t>(value < 0 ? -value - 1 : value); }

// sh(X, s) of the test, in the 20-bit word
int64_t conc_threshold(const StatSums& sums, uint32_t log_windows, uint32_t conc_shift, int h) {
  uint64_t ored = 0;
  for (int lane = 0; lane < kLanes; ++lane) ored |= sums.power[lane] | magnitude(sums.pair[lane]);
  const int e = std::max(0, bit_count(ored) - 14);
  const int ex = std::max(0, e - 3);
  const int64_t x = static_cast<int64_t>(sums.power[0] >> ex) + static_cast<int64_t>(sums.power[1] >> ex) -
                    2 * floor_shift(sums.pair[0], ex);
  const int shift = static_cast<int>(log_windows + conc_shift) + h + 2 - ex;
  if (shift >= 0) return floor_shift(x, shift);
  const int64_t word_max = (int64_t{1} << 19) - 1;
  return std::max(-word_max - 1, std::min(word_max, floor_shift(x, std::max(shift, -40))));
}

struct ConcCase {
  StatSums sums;
  uint32_t conc_shift = 0;
  int h = 0;
  int64_t variance = 0;   // V = bq - bs^2
  int64_t threshold = 0;  // sh(X, s)
};

// Sums with J = 1024, a BQ that takes class shift h, lane sums that keep the
// offset test quiet and a V that lies `distance` above the threshold
ConcCase concentration_case(Bench& bench, uint32_t log_windows, uint32_t conc_shift, int h, int distance) {
  const double windows = std::ldexp(1.0, static_cast<int>(log_windows));
  const double tap_power = windows * kTapLimit * kTapLimit;
  for (int attempt = 0; attempt < 100; ++attempt) {
    ConcCase c;
    c.conc_shift = conc_shift;
    c.h = h;
    StatSums& s = c.sums;
    s.count = kCountMax;
    s.blocks = tic::kConcBlocksNeeded;
    s.windows = static_cast<uint32_t>(windows);

    // Variance and block mean, with at least 2^-CONC_SHIFT of the lane
    // difference's power in the block averages
    const int scale = h + static_cast<int>(conc_shift);
    const double bq_start = bench.real(kConcMantissaLow, 0.8 * kConcMantissaHigh);
    const double variance_high = std::min(bq_start, 0.8 * std::ldexp(1.0, 24 - scale));
    const double variance_low =
        std::min(variance_high, std::max(64.0, std::ldexp(bq_start, -static_cast<int>(conc_shift))));
    const double variance = bench.real(variance_low, variance_high);
    int64_t bs = static_cast<int64_t>(std::sqrt(std::max(0.0, bq_start - variance)));
    if (bench.chance(0.5)) bs = -bs;
    const int half = h / 2;
    s.block_sum = (bs * (int64_t{1} << half)) * (int64_t{1} << tic::kConcLogBlocks) +
                  static_cast<int64_t>(bench.uniform(0, (uint64_t{1} << (tic::kConcLogBlocks + half)) - 1));

    // Lanes 0 and 1 carry a difference power that puts the threshold near V
    const double difference = windows * std::ldexp(variance, scale + 2);
    const double power = bench.real(difference / 4 * 1.1, 0.95 * tap_power);
    for (int lane = 0; lane < kLanes; ++lane) {
      s.power[lane] = static_cast<uint64_t>(power * (1.0 + bench.real(-0.005, 0.005)));
    }
    const double pair = (static_cast<double>(s.power[0]) + static_cast<double>(s.power[1]) - difference) / 2;
    for (int lane = 0; lane < kLanes; ++lane) {
      s.pair[lane] = static_cast<int64_t>(lane == 0 ? pair : pair * (1.0 + bench.real(-0.005, 0.005)));
      const int next = (lane + 1) % kLanes;
      const auto bound = static_cast<int64_t>(
          std::sqrt(static_cast<double>(s.power[lane]) * static_cast<double>(s.power[next])));
      s.pair[lane] = std::max(-bound, std::min(bound, s.pair[lane]));
    }
    for (int64_t& sum : s.lane_sum) {
      sum = bench.uniform_signed(-2 * int64_t{kCountMax}, 2 * int64_t{kCountMax});
    }

    // V placed against the threshold, BQ's dropped bits at random
    c.threshold = conc_threshold(s, log_windows, conc_shift, h);
    c.variance = c.threshold + distance;
    const int64_t bq = c.variance + bs * bs;
    if (c.variance < 0 || bq < kConcMantissaLow + kConcMargin || bq >= kConcMantissaHigh - kConcMargin) {
      continue;
    }
    const int dropped = tic::kConcLogBlocks + h;
    s.block_square = (static_cast<uint64_t>(bq) << dropped) + bench.uniform(0, (uint64_t{1} << dropped) - 1);
    return c;
  }
  fail("no concentration case placed near the threshold");
}

void require(bool condition, const std::string& what) {
  if (!condition) fail("test did not reach its goal: " + what);
}

// Tests

void test_random(Bench& bench) {
  const uint64_t updates = bench.options.number("updates", 400);
  enter_track(bench);
  for (uint64_t k = 0; k < updates; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    LoopConfig config = bench.chance(0.3) ? reset_config() : random_config(bench);
    Plan plan = make_plan(bench, random_kind(bench), config);
    if (bench.chance(0.05)) {
      // A long accumulation against a small starvation limit
      plan.gap = bench.uniform(1000, 5000);
      plan.config.starve_limit = static_cast<uint32_t>(bench.uniform(1, 4));
      bench.config().loop.starve_limit = plan.config.starve_limit;
    }
    if (bench.chance(0.05)) {
      plan.lock_from = bench.uniform(0, tic::kLoopCommitDelay + 8);
      plan.lock_cycles = bench.uniform(1, 600);
    }
    bench.run_update(plan);
  }
  bench.step(8);
  require(bench.tally.commits + bench.tally.discarded == updates, "every update ran");
  require(bench.tally.reasons[0][0] > updates / 4 && bench.tally.reasons[1][0] > updates / 4 &&
              bench.tally.reasons[2][0] > updates / 4,
          "a quarter of the updates learned in every loop");
}

void test_saturate(Bench& bench) {
  enter_track(bench);
  LoopConfig config = reset_config();
  config.conv_threshold = 65535;
  config.conv_count = 255;
  config.div_threshold = 0;
  config.div_count = 255;
  config.power_floor = 16;
  for (auto& step : config.step) {
    step.gear_updates = 2;
    step.shift_start = 0;
    step.shift_final = 3;
  }

  // Enough learned updates for UPDATES and both runs to saturate and hold
  const uint64_t learned = bench.options.number("updates", 300);
  for (uint64_t k = 0; k < learned; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    Plan plan = make_plan(bench, "tone", config);
    plan.config_changes = false;
    plan.new_active = k == 0;
    if (k == 0) {
      for (int kind = 0; kind < kCoefKinds; ++kind) {
        for (int32_t& value : tic::coef_field(plan.active, static_cast<tic::CoefKind>(kind))) {
          value = static_cast<int32_t>(bench.uniform_signed(-16, 16));
        }
      }
    }
    for (int64_t& sum : plan.sums.lane_sum) {
      sum = bench.uniform_signed(-2 * int64_t{plan.sums.count}, 2 * int64_t{plan.sums.count});
    }
    bench.run_update(plan);
  }

  // Steps above LAST_STEP's range: a dead lane gives the gain loop an error
  // of nearly 2^16 at SHIFT 0, and leakage adds to the clamped step
  LoopConfig big = config;
  big.spread_shift = 0;
  big.conv_threshold = 65535;
  for (auto& step : big.step) {
    step.shift_start = 0;
    step.shift_final = 0;
    step.gear_updates = 0;
    step.step_max = 65535;
    step.leak_shift = static_cast<uint32_t>(bench.uniform(1, 3));
  }
  for (int k = 0; k < 40; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    Plan plan = make_plan(bench, "tone", big);
    // Fifteen lanes share a total just below a power of two
    StatSums& s = plan.sums;
    const uint64_t total = (uint64_t{1} << (29 + bench.uniform(0, 7))) - 1;
    for (int lane = 0; lane < kLanes; ++lane) {
      s.power[lane] = total / (kLanes - 1) - bench.uniform(0, 64);
      s.pair[lane] = 0;
    }
    const int dead = static_cast<int>(bench.uniform(0, kLanes - 1));
    s.power[dead] = 0;
    plan.new_active = true;
    plan.active = random_active(bench);
    for (int lane = 0; lane < kLanes; ++lane) plan.active.gain[lane] = -2048 + static_cast<int32_t>(bench.uniform(0, 64));
    bench.run_update(plan);
  }
  bench.step(8);
  const Tally& t = bench.tally;
  require(t.updates_saturated > 0, "UPDATES at 255");
  require(t.conv_count_255 > 0 && t.div_count_255 > 0, "monitor runs at 255");
  require(t.last_step_saturated > 0, "a largest step above 65535");
  for (int loop = 0; loop < kLoops; ++loop) require(bench.updates(loop) == tic::kUpdatesMax, "UPDATES held at 255");
}

void test_extremes(Bench& bench) {
  static const char* const kinds[] = {"zero", "zero_count", "limits", "fullscale", "clip", "spread",
                                      "concentration", "mismatch", "offset_tone", "low", "nyquist", "dc"};
  const uint64_t rounds = bench.options.number("rounds", 20);
  enter_track(bench);
  for (uint64_t round = 0; round < rounds; ++round) {
    for (const char* kind : kinds) {
      bench.set_next_log_windows(bench.chance(0.5) ? kLogWindowsMax : random_log_windows(bench));
      LoopConfig config = bench.chance(0.5) ? reset_config() : random_config(bench);
      if (bench.chance(0.3)) config.power_floor = 0;
      if (bench.chance(0.3)) {
        for (auto& step : config.step) {
          step.step_max = 65535;
          step.shift_start = static_cast<uint32_t>(bench.uniform(0, 31));
          step.shift_final = static_cast<uint32_t>(bench.uniform(0, 31));
          step.leak_shift = static_cast<uint32_t>(bench.uniform(0, 31));
        }
      }
      Plan plan = make_plan(bench, kind, config);
      if (bench.chance(0.3)) {
        plan.new_active = true;
        plan.active = random_active(bench);
      }
      bench.run_update(plan);
    }
  }
  bench.step(8);
}

// Vectors held at both limits of their range. In the first update lanes 0
// to 6 sit at lo and 7 to 15 at hi, and every loop steps by zero.
void test_clamp_mean(Bench& bench) {
  enter_track(bench);
  LoopConfig config = reset_config();
  config.spread_shift = 0;
  const uint64_t updates = bench.options.number("updates", 60);
  uint64_t checked = 0;
  for (uint64_t k = 0; k < updates; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    for (auto& step : config.step) step.step_max = k == 0 || bench.chance(0.5) ? 0 : bench.uniform(1, 1024);
    Plan plan = make_plan(bench, "tone", config);
    plan.config_changes = false;
    plan.new_active = true;
    const int low_lanes = k == 0 ? 7 : static_cast<int>(bench.uniform(1, 15));
    std::array<int, kLanes> order{};
    for (int lane = 0; lane < kLanes; ++lane) order[lane] = lane;
    if (k != 0) {
      for (int lane = kLanes - 1; lane > 0; --lane) {
        std::swap(order[lane], order[bench.uniform(0, lane)]);
      }
    }
    for (int kind = 0; kind < kCoefKinds; ++kind) {
      const auto coef = static_cast<tic::CoefKind>(kind);
      const tic::Range range = tic::loop_range(coef);
      auto& field = tic::coef_field(plan.active, coef);
      for (int rank = 0; rank < kLanes; ++rank) {
        int32_t value = rank < low_lanes ? range.lo : range.hi;
        if (k != 0 && bench.chance(0.2)) value = static_cast<int32_t>(bench.uniform_signed(range.lo, range.hi));
        field[order[rank]] = value;
      }
    }
    const Outcome outcome = bench.run_update(plan);
    if (!outcome.committed) continue;
    for (int loop = 0; loop < kLoops; ++loop) {
      if (outcome.result.reason[loop] != 0) continue;
      int64_t total = 0;
      for (const int32_t value : tic::coef_field(bench.active(), static_cast<tic::CoefKind>(loop))) total += value;
      if (total != 0) fail("loop " + std::to_string(loop) + " committed a vector summing to " + std::to_string(total));
      ++checked;
    }
  }
  bench.step(8);
  require(checked >= updates, "learned vectors checked");
}

void test_freeze_reasons(Bench& bench) {
  static const char* const kinds[] = {"low", "clip", "offset_tone", "concentration", "spread",
                                      "nyquist", "dc", "tone"};
  const uint64_t rounds = bench.options.number("rounds", 12);
  enter_track(bench);
  for (uint64_t round = 0; round < rounds; ++round) {
    for (const char* kind : kinds) {
      bench.set_next_log_windows(random_log_windows(bench));
      LoopConfig config = reset_config();
      config.loop_enable = bench.chance(0.7) ? 7u : static_cast<uint32_t>(bench.uniform(0, 6));
      Plan plan = make_plan(bench, kind, config);
      bench.run_update(plan);
    }

    // TRACK left between updates: REASON 2, a restore sets the gears, and an
    // accumulation that ended before its update started is discarded
    const Outcome left = [&bench] {
      bench.set_next_log_windows(random_log_windows(bench));
      Plan plan = make_plan(bench, "tone", reset_config());
      plan.leave_track = bench.uniform(0, tic::kUpdateStartDelay - 2);
      if (bench.chance(0.5)) plan.leave_track = kNever;
      return bench.run_update(plan);
    }();
    if (left.committed) {
      bench.request_track(false);
    }
    bench.step(bench.uniform(2, 40));
    if (bench.chance(0.7)) {
      LoopConfig restored = random_config(bench);
      bench.config().loop = restored;
      bench.restore_at(bench.cycle() + bench.uniform(1, 20));
      ++bench.tally.restores;
    }
    bench.step(bench.uniform(30, 80));
    ++bench.tally.track_exits;
    enter_track(bench);
  }
  bench.step(8);
  const Tally& t = bench.tally;
  for (int reason : {tic::kReasonLowPower, tic::kReasonSpread}) {
    require(t.reasons[1][reason] > 0 && t.reasons[2][reason] > 0, "reason " + std::to_string(reason));
  }
  require(t.reasons[0][tic::kReasonOffsetTone] > 0, "reason 5");
  require(t.reasons[2][tic::kReasonNyquist] > 0 && t.reasons[2][tic::kReasonNearDc] > 0, "reasons 7 and 8");
  require(t.reasons[0][tic::kReasonClipping] > 0 && t.reasons[0][tic::kReasonDisabled] > 0, "reasons 1 and 4");
  require(t.discarded > 0, "a discarded accumulation");
}

void test_snapshot_wait(Bench& bench) {
  const uint64_t updates = bench.options.number("updates", 120);
  const uint64_t delay = tic::kLoopCommitDelay;
  enter_track(bench);
  for (uint64_t k = 0; k < updates; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    Plan plan = make_plan(bench, random_kind(bench), bench.chance(0.5) ? reset_config() : random_config(bench));
    switch (k % 6) {
      case 0:  // lock over the commit cycle
        plan.lock_from = bench.uniform(tic::kUpdateStartDelay, delay);
        plan.lock_cycles = delay - plan.lock_from + bench.uniform(1, 400);
        break;
      case 1:  // lock taken exactly in the commit cycle
        plan.lock_from = delay;
        plan.lock_cycles = bench.uniform(1, 100);
        break;
      case 2:  // lock released just before the commit cycle
        plan.lock_from = bench.uniform(tic::kUpdateStartDelay, delay - 1);
        plan.lock_cycles = delay - plan.lock_from;
        break;
      case 3:  // walk during the update, released long before the commit
        plan.lock_from = bench.uniform(0, delay - 200);
        plan.lock_cycles = bench.uniform(20, 150);
        break;
      case 4:  // a long lock
        plan.lock_from = bench.uniform(0, delay);
        plan.lock_cycles = delay - plan.lock_from + bench.uniform(1000, 4000);
        break;
      default:  // lock released in the commit cycle
        plan.lock_from = bench.uniform(tic::kUpdateStartDelay, delay - 1);
        plan.lock_cycles = delay - plan.lock_from + 1;
        break;
    }
    bench.run_update(plan);
  }
  bench.step(8);
  require(bench.tally.lock_waits >= updates / 2, "commits held by the snapshot lock");
  require(bench.tally.bank_refused > 0, "bank reads refused during a walk");
}

void test_soft_reset(Bench& bench) {
  const uint64_t updates = bench.options.number("updates", 120);
  const uint64_t delay = tic::kLoopCommitDelay;
  const std::string placement = bench.options.text("placement");
  if (!placement.empty() && placement != "edges") fail("+placement takes only the value edges");
  enter_track(bench);
  for (uint64_t k = 0; k < updates; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    Plan plan = make_plan(bench, random_kind(bench), bench.chance(0.5) ? reset_config() : random_config(bench));

    // +placement=edges keeps soft resets out of the computing part of an
    // update: at its start, in its commit cycle and while it waits
    const uint64_t choice = placement == "edges" && k % 6 == 3 ? 0 : k % 6;
    switch (choice) {
      case 0:  // in the commit cycle
        plan.soft_reset = delay;
        break;
      case 1:  // in the commit cycle of a commit that waited for the lock
        plan.lock_from = bench.uniform(tic::kUpdateStartDelay, delay);
        plan.lock_cycles = delay - plan.lock_from + bench.uniform(1, 200);
        plan.soft_reset = plan.lock_from + plan.lock_cycles;
        break;
      case 2:  // while the commit waits
        plan.lock_from = bench.uniform(tic::kUpdateStartDelay, delay);
        plan.lock_cycles = delay - plan.lock_from + bench.uniform(10, 200);
        plan.soft_reset = delay + bench.uniform(1, plan.lock_from + plan.lock_cycles - delay - 1);
        break;
      case 3:  // while the update computes
        plan.soft_reset = bench.uniform(tic::kUpdateStartDelay, delay - 1);
        break;
      case 4:  // around the update start
        plan.soft_reset = tic::kUpdateStartDelay + bench.uniform(0, 2) - 1;
        break;
      default:  // no soft reset, so learned state builds up between them
        break;
    }
    bench.run_update(plan);
  }
  bench.step(8);
  require(bench.tally.commit_soft_resets > 0, "a soft reset in the commit cycle");
  require(bench.tally.soft_resets >= updates / 2, "soft resets during updates");
}

// The concentration test decided within a few steps of V of its threshold,
// with BQ's class shift at 2, 4 and 6 and CONC_SHIFT from 0 to 6
void test_concentration(Bench& bench) {
  static const int kShifts[] = {2, 4, 6};
  const uint64_t updates = bench.options.number("updates", 120);
  std::array<std::array<uint64_t, 2>, 3> decided{};
  std::array<uint64_t, 7> conc_shifts{};
  enter_track(bench);
  for (uint64_t k = 0; k < updates; ++k) {
    bench.set_next_log_windows(random_log_windows(bench));
    const uint32_t log_windows = bench.accumulation_log_windows();
    const int shift_index = static_cast<int>(k % 3);
    const int h = kShifts[shift_index];
    const uint32_t conc_shift = bench.chance(0.3) ? 2u : static_cast<uint32_t>(bench.uniform(0, 6));
    const bool fire = (k / 3) % 2 == 1;
    const int distance = fire ? static_cast<int>(bench.uniform(1, kConcMargin))
                              : -static_cast<int>(bench.uniform(0, kConcMargin));
    const ConcCase c = concentration_case(bench, log_windows, conc_shift, h, distance);

    LoopConfig config = reset_config();
    config.conc_shift = conc_shift;
    Plan plan;
    plan.kind = "concentration_edge";
    plan.config = config;
    plan.sums = c.sums;
    plan.gap = bench.uniform(2, 64);
    plan.new_active = true;
    plan.active = random_active(bench);
    const int32_t common = static_cast<int32_t>(bench.uniform_signed(-16, 16));
    plan.active.offset.fill(common);

    // The model's verdict, and that it turns over right next to this V
    if (tic::offset_test(c.sums, plan.active.offset)) fail("the offset test fires on a concentration case");
    const bool verdict = tic::concentration_test(c.sums, log_windows, conc_shift);
    if (verdict != fire) {
      fail("the model's concentration test " + std::string(verdict ? "fires" : "stays quiet") +
           " at V = " + std::to_string(c.variance) + " against sh(X, s) = " + std::to_string(c.threshold) +
           " (h " + std::to_string(h) + ", CONC_SHIFT " + std::to_string(conc_shift) + ", W " +
           std::to_string(log_windows) + ")");
    }
    StatSums across = c.sums;
    const uint64_t step = uint64_t{1} << (tic::kConcLogBlocks + h);
    across.block_square = fire ? across.block_square - static_cast<uint64_t>(distance) * step
                               : across.block_square + static_cast<uint64_t>(1 - distance) * step;
    if (tic::concentration_test(across, log_windows, conc_shift) == verdict) {
      fail("the model's concentration test does not turn over next to V = " + std::to_string(c.variance));
    }

    const Outcome outcome = bench.run_update(plan);
    if (!outcome.committed) continue;
    const uint32_t reason = outcome.result.reason[0];
    if (reason != (verdict ? tic::kReasonOffsetTone : tic::kReasonLearned)) {
      fail("the offset loop's expected reason is " + std::to_string(reason) + " for a concentration case");
    }
    ++decided[shift_index][verdict ? 1 : 0];
    ++conc_shifts[conc_shift];
  }
  bench.step(8);

  std::printf("concentration test: quiet/fired at h=2 %llu/%llu, h=4 %llu/%llu, h=6 %llu/%llu; "
              "CONC_SHIFT 0..6:",
              static_cast<unsigned long long>(decided[0][0]), static_cast<unsigned long long>(decided[0][1]),
              static_cast<unsigned long long>(decided[1][0]), static_cast<unsigned long long>(decided[1][1]),
              static_cast<unsigned long long>(decided[2][0]), static_cast<unsigned long long>(decided[2][1]));
  for (const uint64_t count : conc_shifts) std::printf(" %llu", static_cast<unsigned long long>(count));
  std::printf("\n");
  for (int index = 0; index < 3; ++index) {
    const std::string shift = "h=" + std::to_string(kShifts[index]);
    require(decided[index][0] > 0, "a quiet concentration test next to its threshold at " + shift);
    require(decided[index][1] > 0, "a firing concentration test next to its threshold at " + shift);
  }
  require(bench.tally.commits == updates, "every update committed");
}
}  // namespace

const std::vector<TestEntry>& test_table() {
  static const std::vector<TestEntry> table = {
      {"loop_unit_random", test_random},
      {"loop_unit_saturate", test_saturate},
      {"loop_unit_extremes", test_extremes},
      {"loop_unit_clamp_mean", test_clamp_mean},
      {"loop_unit_freeze_reasons", test_freeze_reasons},
      {"loop_unit_snapshot_wait", test_snapshot_wait},
      {"loop_unit_soft_reset", test_soft_reset},
      {"loop_unit_concentration", test_concentration},
  };
  return table;
}

void print_report(Bench& bench, double seconds) { report(bench, seconds); }

}  // namespace loopunit

int main(int argc, char** argv) {
  std::unique_ptr<loopunit::Bench> bench;
  const auto began = std::chrono::steady_clock::now();
  auto seconds = [&began] {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  };
  return testbench::run_main(
      argc, argv,
      [&](const loopunit::Options& options) {
        const loopunit::TestFunction run = testbench::find_test(loopunit::test_table(), options.test);
        bench = std::make_unique<loopunit::Bench>(options);
        bench->reset(bench->uniform(8, 16));
        run(*bench);
        bench->finish();
        loopunit::print_report(*bench, seconds());
      },
      [&] {
        if (bench) loopunit::print_report(*bench, seconds());
      });
}
