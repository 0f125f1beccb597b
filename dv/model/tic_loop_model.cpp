// Loop engine: update tests, loops, gear schedule and health, stepped per update

#include "tic_loop_model.h"

#include <algorithm>

#include "tic_arith.h"

namespace tic {

namespace {

constexpr Wide kWordMax = (Wide{1} << (kWordBits - 1)) - 1;
constexpr Wide kOperandMin = -(Wide{1} << (kOperandBits - 1));
constexpr Wide kOperandMax = (Wide{1} << (kOperandBits - 1)) - 1;
constexpr int kGainNormShift = 15;
constexpr int kSkewNormShift = 15;

Wide wide_abs(Wide value) { return value < 0 ? -value : value; }

// Shift that leaves the OR of a class's magnitudes in 15-bit mantissas
int class_shift(Wide ored) { return std::max(0, bits(ored) - (kMantissaBits - 1)); }

// Offset error of every lane, shared by the offset test and the offset loop
LaneErrors lane_offsets(const Mantissas& m, uint32_t count) {
  const int shift = lead(count) - 1 - m.f;
  LaneErrors n{};
  for (int lane = 0; lane < kLanes; ++lane) n[lane] = shift_word(m.dm(lane), shift);
  return n;
}

}  // namespace

// Helpers

Range loop_range(CoefKind kind) {
  if (kind == kSkew) return {-kSkewLimit, kSkewLimit};
  const int bits = coef_bits(kind);
  return {-(1 << (bits - 1)), (1 << (bits - 1)) - 1};
}

uint32_t step_limit(CoefKind kind, const LoopConfig::Step& step, const Gear& gear) {
  if (kind != kSkew) return step.step_max;
  return gear.k >= 32 ? 0u : step.step_max >> gear.k;
}

int bits(Wide value) {
  int count = 0;
  while (value > 0) {
    value >>= 1;
    ++count;
  }
  return count;
}

int lead(Wide value) { return value > 0 ? bits(value) - 1 : 0; }

Wide mag(Wide value) { return value < 0 ? -value - 1 : value; }

Wide shift_signed(Wide value, int shift) {
  if (shift <= 0) return value * (Wide{1} << -shift);
  if (shift >= 126) return value < 0 ? -1 : 0;
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

Wide sat_width(Wide value, int width) {
  const Wide limit = Wide{1} << (width - 1);
  return std::clamp(value, -limit, limit - 1);
}

// A left shift by 64 or more saturates any non-zero value below 2^60
Wide shift_width(Wide value, int shift, int width) {
  if (shift >= 0) return shift_signed(value, shift);
  return sat_width(shift_signed(value, std::max(shift, -64)), width);
}

Wide sat_word(Wide value) { return sat_width(value, kWordBits); }

Wide shift_word(Wide value, int shift) { return shift_width(value, shift, kWordBits); }

Mantissas mantissas(const StatSums& sums) {
  Mantissas m;
  Wide products = 0;
  Wide means = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    products |= Wide{sums.power[lane]} | mag(sums.pair[lane]);
    means |= mag(sums.lane_sum[lane]);
  }
  m.e = class_shift(products);
  m.f = class_shift(means);
  for (int lane = 0; lane < kLanes; ++lane) {
    m.p[lane] = Wide{sums.power[lane]} >> m.e;
    m.r[lane] = shift_signed(sums.pair[lane], m.e);
    m.m[lane] = shift_signed(sums.lane_sum[lane], m.f);
    m.sp += m.p[lane];
    m.sr += m.r[lane];
    m.sm += m.m[lane];
  }
  return m;
}

// Update tests

// Offsets relative to the floored lane mean of the active set, with C read
// as an 8-bit mantissa cm and the comparison scaled by 2^-lead(C)
bool offset_test(const StatSums& sums, const LaneValues& active_offsets) {
  const Mantissas m = mantissas(sums);
  const LaneErrors n = lane_offsets(m, sums.count);
  const int count_lead = lead(sums.count);
  const Wide cm = shift_signed(sums.count, count_lead - kCountMantissaLead);
  int64_t offset_total = 0;
  for (const int32_t value : active_offsets) offset_total += value;
  const int64_t offset_mean = shift_right(offset_total, 4);
  for (int lane = 0; lane < kLanes; ++lane) {
    const Wide held = shift_signed(cm * (active_offsets[lane] - offset_mean), kCountMantissaLead);
    if (wide_abs(held + n[lane]) > kOffsetTestLimit * cm) return true;
  }
  return false;
}

// BQ and BS are read with an even shift h, so that bs^2 takes 2h
bool concentration_test(const StatSums& sums, uint32_t log_windows, uint32_t conc_shift) {
  if (sums.blocks != kConcBlocksNeeded) return false;
  const Mantissas m = mantissas(sums);
  int h = std::max(0, bits(Wide{sums.block_square} >> kConcLogBlocks) - kConcMantissaBits);
  h += h & 1;
  const Wide bq = Wide{sums.block_square} >> (kConcLogBlocks + h);
  const Wide bs = shift_signed(shift_signed(sums.block_sum, kConcLogBlocks), h / 2);
  const Wide variance = bq - bs * bs;
  // Lanes 0 and 1 can differ by less than one mantissa LSB, so X is read
  // with three bits more. Each P term stays below 2^17, so X fits the word.
  const int extra = std::max(0, m.e - kConcExtraBits);
  const Wide difference = (Wide{sums.power[0]} >> extra) + (Wide{sums.power[1]} >> extra) -
                          2 * shift_signed(sums.pair[0], extra);
  const int shift = static_cast<int>(log_windows + conc_shift) + h + 2 - extra;
  return variance > shift_word(difference, shift);
}

std::array<uint32_t, kLoops> update_reasons(const StatSums& sums, uint32_t log_windows,
                                            const LoopConfig& config,
                                            const LaneValues& active_offsets) {
  const Mantissas m = mantissas(sums);
  const bool clipping = Wide{sums.clip} > ((Wide{1} << log_windows) >> config.clip_shift);

  // POWER_FLOOR scaled to the mantissas, saturated both ways
  const int floor_shift = m.e - static_cast<int>(log_windows) - 4;
  const Wide floor = std::min(shift_signed(config.power_floor, std::max(floor_shift, -40)),
                              kWordMax);
  const bool low_power = m.sp < floor;
  const bool offset_tone = offset_test(sums, active_offsets) ||
                           concentration_test(sums, log_windows, config.conc_shift);

  bool spread = false;
  const Wide spread_limit = m.sp >> config.spread_shift;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (wide_abs(m.dp(lane)) > spread_limit || wide_abs(m.dr(lane)) > spread_limit) {
      spread = true;
    }
  }
  const int nyquist_shift = static_cast<int>(config.nyquist_shift);
  const int dc_shift = static_cast<int>(config.dc_shift);
  const bool nyquist = shift_word(m.sp + m.sr, -nyquist_shift) < m.sp;
  const bool near_dc = shift_word(m.sp - m.sr, -dc_shift) < m.sp;

  std::array<uint32_t, kLoops> reason{};
  for (int loop = 0; loop < kLoops; ++loop) {
    const bool offset = loop == TIC_LOOP_OFFSET;
    const bool skew = loop == TIC_LOOP_SKEW;
    if (((config.loop_enable >> loop) & 1u) == 0) {
      reason[loop] = kReasonDisabled;
    } else if (clipping) {
      reason[loop] = kReasonClipping;
    } else if (!offset && low_power) {
      reason[loop] = kReasonLowPower;
    } else if (offset && offset_tone) {
      reason[loop] = kReasonOffsetTone;
    } else if (!offset && spread) {
      reason[loop] = kReasonSpread;
    } else if (skew && nyquist) {
      reason[loop] = kReasonNyquist;
    } else if (skew && near_dc) {
      reason[loop] = kReasonNearDc;
    } else {
      reason[loop] = kReasonLearned;
    }
  }
  return reason;
}

// Loop errors

LaneErrors offset_errors(const StatSums& sums) {
  return lane_offsets(mantissas(sums), sums.count);
}

LaneErrors gain_errors(const StatSums& sums) {
  const Mantissas m = mantissas(sums);
  const int shift = lead(m.sp) - kGainNormShift;
  LaneErrors n{};
  for (int lane = 0; lane < kLanes; ++lane) n[lane] = shift_word(-m.dp(lane), shift);
  return n;
}

// The pair statistic 2 SP R[l] - SR (P[l] + P[l+1]), taken on the lane
// deviations with SP and SR reduced to the 14-bit operands a and b
LaneErrors skew_errors(const StatSums& sums) {
  const Mantissas m = mantissas(sums);
  const int k = std::max(0, bits(m.sp) - (kOperandBits - 1));
  const Wide a = m.sp >> k;
  const Wide b = std::clamp(shift_signed(m.sr, k), kOperandMin, kOperandMax);

  Wide deviations = 0;
  for (int lane = 0; lane < kLanes; ++lane) deviations |= mag(m.dp(lane)) | mag(m.dr(lane));
  const int d = std::max(0, bits(deviations) - (kOperandBits - 1));
  std::array<Wide, kLanes> dp{};
  std::array<Wide, kLanes> dr{};
  for (int lane = 0; lane < kLanes; ++lane) {
    dp[lane] = shift_signed(m.dp(lane), d);
    dr[lane] = shift_signed(m.dr(lane), d);
  }

  const Wide norm = a * (std::max<Wide>(0, a - b) >> 1);
  const int shift = lead(norm) + k - d - kSkewNormShift - kSkewGuardBits;

  // Prefix sums with four guard bits, then their mean removed. At low
  // frequencies the sums pass 2^19 in most updates, and a 20-bit chain that
  // saturated there would turn the signs of the later lanes, so the chain
  // takes two words.
  std::array<Wide, kLanes> p{};
  for (int lane = 0; lane + 1 < kLanes; ++lane) {
    const Wide q = 2 * (a * dr[lane]) - b * dp[lane] - b * dp[lane + 1];
    p[lane + 1] = sat_width(p[lane] + shift_width(q, shift, kChainBits), kChainBits);
  }
  Wide mean = 0;
  for (const Wide value : p) mean += shift_signed(value, kSkewGuardBits);

  LaneErrors n{};
  for (int lane = 0; lane < kLanes; ++lane) {
    n[lane] = sat_word(shift_signed(sat_width(mean - p[lane], kChainBits), kSkewGuardBits));
  }
  return n;
}

// Configuration read by the update

void read_config(LoopConfig& held, const LoopConfig& now, uint64_t since_start) {
  if (since_start == kReadTests) {
    held.loop_enable = now.loop_enable;
    held.clip_shift = now.clip_shift;
    held.power_floor = now.power_floor;
    held.conc_shift = now.conc_shift;
    held.spread_shift = now.spread_shift;
    held.nyquist_shift = now.nyquist_shift;
    held.dc_shift = now.dc_shift;
  }
  for (int loop = 0; loop < kLoops; ++loop) {
    if (since_start == kReadStep[loop]) held.step[loop] = now.step[loop];
  }
  if (since_start == kReadMonitors) {
    held.conv_threshold = now.conv_threshold;
    held.conv_count = now.conv_count;
    held.div_threshold = now.div_threshold;
    held.div_count = now.div_count;
  }
}

// Monitors

bool monitor_update(Monitor& monitor, bool hit, uint32_t count) {
  const bool before = monitor.flag;
  monitor.run = hit ? std::min(monitor.run + 1, kMonitorRunMax) : 0;
  monitor.flag = monitor.run >= count;
  return monitor.flag && !before;
}

// Steps

uint16_t dither_lfsr_step(uint16_t state) {
  const uint32_t s = state;
  const uint32_t feedback = ((s >> 15) ^ (s >> 13) ^ (s >> 12) ^ (s >> 10)) & 1u;
  return static_cast<uint16_t>(((s << 1) | feedback) & 0xFFFFu);
}

int64_t dither(uint16_t state, uint32_t shift) {
  const int64_t s = state;
  if (shift <= static_cast<uint32_t>(kDitherBits)) return s >> (kDitherBits - shift);
  return s << (shift - kDitherBits);
}

// GEAR_UPDATES = 0 puts the loop straight into its final gear
uint32_t loop_shift(const LoopConfig::Step& step, const Gear& gear) {
  if (step.gear_updates == 0) return step.shift_final;
  return std::min(step.shift_start + gear.k, step.shift_final);
}

void advance_gear(Gear& gear, const LoopConfig::Step& step) {
  if (step.gear_updates == 0) {
    gear = restored_gear(step);
    return;
  }
  gear.u = std::min<uint32_t>(gear.u + 1, 255);
  if (gear.u >= step.gear_updates && step.shift_start + gear.k < step.shift_final) {
    ++gear.k;
    gear.u = 0;
  }
}

Gear restored_gear(const LoopConfig::Step& step) {
  Gear gear;
  gear.k = step.shift_final > step.shift_start ? step.shift_final - step.shift_start : 0;
  return gear;
}

LaneValues zero_sum(const std::array<int64_t, kLanes>& values, int32_t lo, int32_t hi,
                    uint32_t start) {
  std::array<int64_t, kLanes> vector = values;
  const auto lane_at = [start](int k) { return static_cast<int>((start + k) % kLanes); };

  // Spread passes
  for (int pass = 0; pass < kZeroSumPasses; ++pass) {
    int64_t total = 0;
    for (const int64_t value : vector) total += value;
    const bool down = total >= 0;
    std::array<bool, kLanes> free{};
    int64_t free_lanes = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      free[lane] = down ? vector[lane] > lo : vector[lane] < hi;
      if (free[lane]) ++free_lanes;
    }
    const int64_t magnitude = down ? total : -total;
    const int64_t share = total == 0 ? 0 : magnitude / free_lanes;
    const int64_t rest = total == 0 ? 0 : magnitude - free_lanes * share;
    int64_t rank = 0;
    for (int k = 0; k < kLanes; ++k) {
      const int lane = lane_at(k);
      const int64_t extra = free[lane] && rank < rest ? 1 : 0;
      if (free[lane]) ++rank;
      const int64_t moved = down ? vector[lane] - share - extra : vector[lane] + share + extra;
      vector[lane] = std::clamp<int64_t>(moved, lo, hi);
    }
  }

  // Settle pass
  int64_t remainder = 0;
  for (const int64_t value : vector) remainder += value;
  for (int k = 0; k < kLanes; ++k) {
    const int lane = lane_at(k);
    const int64_t settled = std::clamp<int64_t>(vector[lane] - remainder, lo, hi);
    remainder += settled - vector[lane];
    vector[lane] = settled;
  }

  LaneValues out{};
  for (int lane = 0; lane < kLanes; ++lane) out[lane] = static_cast<int32_t>(vector[lane]);
  return out;
}

LoopResult loop_step(const LaneErrors& errors, const LaneValues& active, int32_t lo,
                     int32_t hi, uint32_t shift, const LoopConfig::Step& step, uint32_t limit,
                     uint32_t start, uint16_t& lfsr) {
  LoopResult result;
  std::array<int64_t, kLanes> moved{};
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int i = 0; i < kDitherBits; ++i) lfsr = dither_lfsr_step(lfsr);
    const int64_t bound = limit;
    int64_t st = static_cast<int64_t>(std::clamp<Wide>(
        shift_signed(errors[lane] + dither(lfsr, shift), static_cast<int>(shift)), -bound, bound));
    if (step.leak_shift != 0) st -= shift_right(active[lane], static_cast<int>(step.leak_shift));
    result.largest_step = std::max<uint32_t>(result.largest_step,
                                             static_cast<uint32_t>(st < 0 ? -st : st));
    moved[lane] = std::clamp<int64_t>(int64_t{active[lane]} + st, lo, hi);
  }
  result.next = zero_sum(moved, lo, hi, start);
  for (const int32_t value : result.next) {
    if (value == lo || value == hi) result.clamped = true;
  }
  return result;
}

UpdateResult compute_update(const StatSums& sums, uint32_t log_windows, const LoopConfig& config,
                            const CoefSet& active, const std::array<Gear, kLoops>& gears,
                            uint32_t update_count, uint16_t& lfsr) {
  UpdateResult result;
  result.next = active;
  result.reason = update_reasons(sums, log_windows, config, active.offset);
  for (int loop = 0; loop < kLoops; ++loop) {
    if (result.reason[loop] != kReasonLearned) continue;
    const auto kind = static_cast<CoefKind>(loop);
    const LaneErrors errors = kind == kOffset ? offset_errors(sums)
                              : kind == kGain ? gain_errors(sums)
                                              : skew_errors(sums);
    const Range range = loop_range(kind);
    const LoopResult step =
        loop_step(errors, coef_field(active, kind), range.lo, range.hi,
                  loop_shift(config.step[loop], gears[loop]), config.step[loop],
                  step_limit(kind, config.step[loop], gears[loop]), update_count % kLanes, lfsr);
    coef_field(result.next, kind) = step.next;
    result.learned[loop] = true;
    result.largest_step[loop] = step.largest_step;
    result.clamped[loop] = step.clamped;
  }
  return result;
}

// Loop engine

void LoopEngine::reset() { *this = LoopEngine{}; }

void LoopEngine::clear_calibration() {
  phase_ = Phase::kIdle;
  health_ = {};
  gears_ = {};
  lfsr_ = kDitherSeed;
  update_count_ = 0;
  starve_count_ = 0;
}

uint32_t LoopEngine::health(int loop) const {
  const Health& h = health_[loop];
  uint32_t value = h.learned ? TIC_HEALTH_LEARNED : 0u;
  value |= (h.reason << TIC_HEALTH_REASON_LSB) & TIC_HEALTH_REASON_MASK;
  if (h.converged.flag) value |= TIC_HEALTH_CONVERGED;
  if (h.diverged.flag) value |= TIC_HEALTH_DIVERGED;
  if (h.clamped) value |= TIC_HEALTH_CLAMPED;
  value |= h.updates << TIC_HEALTH_UPDATES_LSB;
  value |= h.last_step << TIC_HEALTH_LAST_STEP_LSB;
  return value;
}

uint32_t LoopEngine::gear() const {
  return (gears_[0].k & 0x1Fu) | ((gears_[1].k & 0x1Fu) << 8) | ((gears_[2].k & 0x1Fu) << 16);
}

bool LoopEngine::bank_port_bounded(uint64_t cycle) const {
  if (start_ == kNever || cycle < start_) return false;
  return cycle <= shadow_until_ || (walks_late() && cycle < commit_);
}

bool LoopEngine::walks_late() const {
  for (const uint64_t count : slot_walks_) {
    if (count > kWalksAbsorbed) return true;
  }
  return false;
}

uint64_t LoopEngine::latest_commit() const {
  return last_window_ + kLoopCommitDelay + kWalkDelay * walks_;
}

// A walk is in flight from a+1 to a+51 at the most, for a SNAPSHOT in cycle a
void LoopEngine::count_walk(uint64_t first_cycle) {
  constexpr uint64_t kWalkSpan = 51;
  const uint64_t bounds[kSlots + 1] = {0, kReadStep[kOffset], kReadStep[kGain], kReadStep[kSkew],
                                       kReadMonitors, kLoopCommitDelay - kUpdateStartDelay};
  ++walks_;
  for (int slot = 0; slot < kSlots; ++slot) {
    if (first_cycle + kWalkSpan >= start_ + bounds[slot] &&
        first_cycle < start_ + bounds[slot + 1]) {
      ++slot_walks_[slot];
    }
  }
}

bool LoopEngine::shadow_open(uint64_t cycle) const { return bank_port_bounded(cycle); }

bool LoopEngine::reason_open(uint64_t cycle) const {
  return wait_from_ != kNever && cycle + 1 == wait_from_;
}

void LoopEngine::compute(const Inputs& inputs, CoefBank& bank) {
  const Statistics& stats = *inputs.statistics;
  const uint32_t log_windows = static_cast<uint32_t>(lead(stats.target_windows()));
  result_ = compute_update(stats.sums(), log_windows, config_, inputs.active, gears_,
                           update_count_, lfsr_);

  // Frozen loops write their active values back
  for (int kind = 0; kind < kCoefKinds; ++kind) {
    const auto coef = static_cast<CoefKind>(kind);
    for (int lane = 0; lane < kLanes; ++lane) {
      bank.write_shadow(coef, lane, coef_field(result_.next, coef)[lane]);
    }
  }
}

void LoopEngine::commit(uint64_t cycle) {
  ++update_count_;
  irq_events_ |= TIC_IRQ_UPDATE_DONE;
  for (int loop = 0; loop < kLoops; ++loop) {
    Health& h = health_[loop];
    h.learned = result_.learned[loop];
    h.reason = result_.reason[loop];
    if (!h.learned) continue;
    h.updates = std::min(h.updates + 1, kUpdatesMax);
    h.last_step = std::min(result_.largest_step[loop], kLastStepMax);
    h.clamped = result_.clamped[loop];
    advance_gear(gears_[loop], config_.step[loop]);

    // Monitors, with the thresholds and counts read by the update
    const uint32_t step = result_.largest_step[loop];
    if (monitor_update(h.converged, step < config_.conv_threshold, config_.conv_count)) {
      irq_events_ |= TIC_IRQ_CONVERGED(loop);
    }
    if (monitor_update(h.diverged, step > config_.div_threshold || h.clamped,
                       config_.div_count)) {
      irq_events_ |= TIC_IRQ_DIVERGED(loop);
    }
  }
  commit_ = cycle;
  commit_end_ = cycle + kCommitWindowCycles;
}

void LoopEngine::count_starvation(const Inputs& inputs) {
  if (inputs.soft_reset || inputs.started) {
    starve_count_ = 0;
    return;
  }
  if (!inputs.track) return;
  // Only the end of a block of kStarveUnit cycles can fire, so a limit
  // lowered below the count fires at the end of the current block
  const uint64_t limit = uint64_t{inputs.config.starve_limit};
  ++starve_count_;
  if (limit != 0 && starve_count_ % kStarveUnit == 0 && starve_count_ / kStarveUnit >= limit) {
    irq_events_ |= TIC_IRQ_STARVED;
    starve_count_ = 0;
  }
}

bool LoopEngine::clock(uint64_t cycle, const Inputs& inputs, CoefBank& bank) {
  const Statistics& stats = *inputs.statistics;
  irq_events_ = 0;
  count_starvation(inputs);
  const bool walk_began = inputs.snapshot_in_flight && !in_flight_before_;
  in_flight_before_ = inputs.snapshot_in_flight;

  // A soft reset discards the update in flight and clears the calibration
  // state. The shadow reload of the same edge is exact from the next cycle.
  if (inputs.soft_reset) {
    if (phase_ != Phase::kIdle && phase_ != Phase::kCommitting) {
      shadow_until_ = std::min(shadow_until_, cycle);
    }
    clear_calibration();
    return false;
  }

  if (inputs.restore_match) {
    for (int loop = 0; loop < kLoops; ++loop) gears_[loop] = restored_gear(inputs.config.step[loop]);
  }
  if (inputs.track && !inputs.track_next) {
    for (Health& h : health_) {
      h.learned = false;
      h.reason = kReasonMode;
    }
  }

  bool commit_now = false;
  switch (phase_) {
    case Phase::kIdle:
      // UPDATE_BUSY from n_last + 48, once the accumulation has ended in TRACK
      if (stats.ended() && inputs.track_next &&
          cycle + 1 >= stats.last_window() + kUpdateStartDelay) {
        phase_ = Phase::kStarting;
        last_window_ = stats.last_window();
        start_ = cycle + 1;
        shadow_until_ = start_ + kReadMonitors - 1;
        wait_from_ = kNever;
        commit_ = kNever;
        ++updates_started_;
        walks_ = 0;
        slot_walks_ = {};
        if (inputs.snapshot_in_flight) count_walk(start_);
      }
      break;
    case Phase::kStarting:
      if (walk_began) count_walk(cycle);
      read_config(config_, inputs.config, cycle - start_);
      if (cycle == start_ + kReadStep[kSkew]) {
        compute(inputs, bank);
        phase_ = Phase::kComputed;
      }
      break;
    case Phase::kComputed:
      if (walk_began) count_walk(cycle);
      read_config(config_, inputs.config, cycle - start_);
      if (stats.loop_committed()) {
        commit(cycle);
        commit_now = true;
        phase_ = Phase::kCommitting;
      } else if (cycle == last_window_ + kLoopCommitDelay) {
        // The commit waits for the snapshot lock
        for (Health& h : health_) h.reason = kReasonSnapshotLock;
        wait_from_ = cycle + 1;
      }
      break;
    case Phase::kCommitting:
      if (cycle >= commit_end_) phase_ = Phase::kIdle;
      break;
  }
  return commit_now;
}

}  // namespace tic
