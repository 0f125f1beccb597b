#include "loop_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>

#include "Vtic_loop_unit.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace loopunit {

namespace {

using testbench::get_field;
using testbench::put_field;

const char* const kKindName[kCoefKinds] = {"offset", "gain", "skew"};

std::string lanes_text(const std::array<int32_t, kLanes>& values) {
  std::string text;
  for (int lane = 0; lane < kLanes; ++lane) text += (lane ? " " : "") + std::to_string(values[lane]);
  return text;
}

template <typename Array>
std::string wide_lanes_text(const Array& values) {
  std::string text;
  for (size_t lane = 0; lane < values.size(); ++lane) {
    text += (lane ? " " : "") + std::to_string(static_cast<long long>(values[lane]));
  }
  return text;
}

std::string set_text(const CoefSet& set) {
  std::string text;
  for (int kind = 0; kind < kCoefKinds; ++kind) {
    text += std::string("    ") + kKindName[kind] + ": " +
            lanes_text(tic::coef_field(set, static_cast<tic::CoefKind>(kind))) + "\n";
  }
  return text;
}

std::string config_text(const LoopConfig& config) {
  std::ostringstream text;
  text << "    enable=" << config.loop_enable << " floor=" << config.power_floor
       << " clip=" << config.clip_shift << " spread=" << config.spread_shift
       << " nyquist=" << config.nyquist_shift << " dc=" << config.dc_shift
       << " conc=" << config.conc_shift << " conv=" << config.conv_threshold << "/"
       << config.conv_count << " div=" << config.div_threshold << "/" << config.div_count
       << " starve=" << config.starve_limit << "\n";
  for (int loop = 0; loop < kLoops; ++loop) {
    const LoopConfig::Step& step = config.step[loop];
    text << "    " << kKindName[loop] << ": start=" << step.shift_start
         << " final=" << step.shift_final << " gear_updates=" << step.gear_updates
         << " leak=" << step.leak_shift << " step_max=" << step.step_max << "\n";
  }
  return text.str();
}

}  // namespace

Bench::Bench(const Options& options_in)
    : options(options_in), rng(options_in.seed), context_(new VerilatedContext) {
  // Random initial state of every register, tied to the seed
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);
  context_->fatalOnError(false);
  if (options.argc > 0) context_->commandArgs(options.argc, options.argv);
  limit_ = options.number("limit", 50'000'000);
  trace_from_ = options.number("trace_from", kNever);
  trace_to_ = options.number("trace_to", 0);

  top_.reset(new Vtic_loop_unit(context_.get()));
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int kind = 0; kind < kCoefKinds; ++kind) {
      const int bits = tic::coef_bits(static_cast<tic::CoefKind>(kind));
      tic::coef_field(active_, static_cast<tic::CoefKind>(kind))[lane] =
          static_cast<int32_t>(uniform_signed(-(1 << (bits - 1)), (1 << (bits - 1)) - 1));
    }
  }
  shadow_ = active_;
  reset_left_ = 1;
  in_reset_ = true;
  apply_inputs();
  top_->clk = 0;
  top_->eval();
}

Bench::~Bench() {
  if (!finished_) top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

void Bench::finish() {
  finished_ = true;
  top_->final();
  if (context_->gotError()) fail("RTL checker failed at the end of the run (message above)");
}

// Random helpers

uint64_t Bench::uniform(uint64_t low, uint64_t high) {
  return std::uniform_int_distribution<uint64_t>(low, high)(rng);
}

int64_t Bench::uniform_signed(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

double Bench::real(double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

double Bench::normal() { return std::normal_distribution<double>(0.0, 1.0)(rng); }

bool Bench::chance(double probability) { return real(0.0, 1.0) < probability; }

// Sequencer

void Bench::reset(uint64_t cycles) {
  reset_left_ = cycles;
  mode_req_track_ = false;
  step(cycles);
}

void Bench::request_track(bool track) { mode_req_track_ = track; }

void Bench::lock(uint64_t from, uint64_t cycles) {
  if (cycles > 0) locks_.emplace_back(from, from + cycles - 1);
}

void Bench::at(uint64_t when, std::function<void()> action) {
  if (when < cycle_) fail("testbench scheduled an action in the past");
  actions_.emplace(when, std::move(action));
}

bool Bench::locked(uint64_t when) const {
  for (const auto& span : locks_) {
    if (when >= span.first && when <= span.second) return true;
  }
  return false;
}

bool Bench::walking(uint64_t when) const {
  for (const auto& span : locks_) {
    if (when > span.first && when <= std::min(span.first + kWalkCycles, span.second)) return true;
  }
  return false;
}

bool Bench::bank_busy(uint64_t when) const {
  return commit_taken_ != kNever && when > commit_taken_ &&
         when <= commit_taken_ + tic::kCommitWindowCycles;
}

int32_t Bench::bank_read(bool active, unsigned kind, unsigned lane) const {
  if (kind >= static_cast<unsigned>(kCoefKinds) || lane >= static_cast<unsigned>(kLanes)) return 0;
  const CoefSet& set = active ? active_ : shadow_;
  return tic::coef_field(set, static_cast<tic::CoefKind>(kind))[lane];
}

// Inputs

void Bench::drive_config() {
  const LoopConfig& loop = config_.loop;
  top_->cfg_log_windows = config_.log_windows & 0x1Fu;
  top_->cfg_loop_enable = loop.loop_enable & 0x7u;
  uint32_t start = 0, final = 0, leak = 0, gear_updates = 0;
  uint64_t step_max = 0;
  for (int l = 0; l < kLoops; ++l) {
    start |= (loop.step[l].shift_start & 0x1Fu) << (5 * l);
    final |= (loop.step[l].shift_final & 0x1Fu) << (5 * l);
    leak |= (loop.step[l].leak_shift & 0x1Fu) << (5 * l);
    gear_updates |= (loop.step[l].gear_updates & 0xFFu) << (8 * l);
    step_max |= uint64_t{loop.step[l].step_max & 0xFFFFu} << (16 * l);
  }
  top_->cfg_shift_start = start;
  top_->cfg_shift_final = final;
  top_->cfg_leak_shift = leak;
  top_->cfg_gear_updates = gear_updates;
  top_->cfg_step_max = step_max;
  top_->cfg_qual_level = config_.qual_level & 0xFFFu;
  top_->cfg_power_floor = loop.power_floor & 0xFFFFFFu;
  top_->cfg_clip_shift = loop.clip_shift & 0x1Fu;
  top_->cfg_spread_shift = loop.spread_shift & 0x1Fu;
  top_->cfg_nyquist_shift = loop.nyquist_shift & 0x1Fu;
  top_->cfg_dc_shift = loop.dc_shift & 0x1Fu;
  top_->cfg_conc_shift = loop.conc_shift & 0x1Fu;
  top_->cfg_agc_holdoff = config_.agc_holdoff & 0xFFFFu;
  top_->cfg_rx_holdoff = config_.rx_holdoff & 0xFFFFu;
  top_->cfg_starve_limit = loop.starve_limit & 0xFFFFFFu;
  top_->cfg_conv_threshold = loop.conv_threshold & 0xFFFFu;
  top_->cfg_conv_count = loop.conv_count & 0xFFu;
  top_->cfg_div_threshold = loop.div_threshold & 0xFFFFu;
  top_->cfg_div_count = loop.div_count & 0xFFu;
}

// The lane sums and the count are exact from n_last + 8 and the engine may
// take them from then on. Before that they move with the accumulation, and
// after the next start they are cleared and move again, so the bench drives
// random values there.
void Bench::drive_statistics(bool final) {
  if (final) {
    for (int lane = 0; lane < kLanes; ++lane) {
      put_field(top_->lane_sum, kLaneSumBits * lane, kLaneSumBits,
                static_cast<uint64_t>(sums_.lane_sum[lane]));
    }
    top_->word_count = sums_.count & mask(kCountBits);
    top_->clip_count = sums_.clip & mask(kClipBits);
    top_->conc_blocks = sums_.blocks & mask(kBlockBits);
    top_->conc_sum = static_cast<uint32_t>(static_cast<uint64_t>(sums_.block_sum) & mask(kBlockSumBits));
    top_->conc_square = sums_.block_square & mask(kBlockSquareBits);
  } else {
    randomize_statistics();
  }
}

void Bench::randomize_statistics() {
  for (int lane = 0; lane < kLanes; ++lane) {
    put_field(top_->lane_sum, kLaneSumBits * lane, kLaneSumBits, rng());
  }
  top_->word_count = rng() & mask(kCountBits);
  top_->clip_count = rng() & mask(kClipBits);
  top_->conc_blocks = rng() & mask(kBlockBits);
  top_->conc_sum = static_cast<uint32_t>(rng() & mask(kBlockSumBits));
  top_->conc_square = rng() & mask(kBlockSquareBits);
}

void Bench::apply_inputs() {
  top_->rst_n = !in_reset_;
  drive_config();
  top_->track = track_;
  top_->soft_reset = soft_now_;
  top_->restore_commit = restore_now_;
  top_->acc_start = 0;
  top_->commit_take = 0;
  top_->rd_grant = 0;
  top_->rd_data = rng() & mask(kCoefBusBits);

  const bool final = acc_open_ && acc_last_ != kNever && cycle_ >= acc_last_ + kLaneSumsDelay;
  if (final || cycle_ % 8 == 0) drive_statistics(final);

  top_->done = track_ && done_flag_;
  top_->ram_gnt = 0;
  if (ram_read_before_) {
    top_->ram_rdata_power = ram_data_power_ & mask(kPowerBits);
    top_->ram_rdata_pair = static_cast<uint64_t>(ram_data_pair_) & mask(kPairBits);
  } else {
    top_->ram_rdata_power = rng() & mask(kPowerBits);
    top_->ram_rdata_pair = rng() & mask(kPairBits);
  }
  const Product& due = products_[cycle_ % products_.size()];
  top_->mul_product = static_cast<uint32_t>(
      (due.valid ? static_cast<uint64_t>(due.value) : rng()) & mask(2 * kMulBits));
}

// Cycle loop

void Bench::step(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) step();
}

void Bench::step() {
  if (cycle_ >= limit_) fail("cycle limit of " + std::to_string(limit_) + " reached");

  // Scheduled actions of this cycle, which may schedule more
  while (true) {
    const auto found = actions_.find(cycle_);
    if (found == actions_.end()) break;
    auto action = std::move(found->second);
    actions_.erase(found);
    action();
  }

  in_reset_ = reset_left_ > 0;
  soft_now_ = !in_reset_ && soft_resets_.count(cycle_) != 0;
  restore_now_ = !in_reset_ && restores_.count(cycle_) != 0;
  apply_inputs();
  top_->clk = 0;
  top_->eval();

  // Sequencer and statistics engine answers within the cycle
  const bool grant = !in_reset_ && top_->rd_req && !walking(cycle_);
  top_->rd_grant = grant;
  if (grant) {
    top_->rd_data = static_cast<uint32_t>(bank_read(top_->rd_active, top_->rd_kind, top_->rd_lane)) &
                    mask(kCoefBusBits);
  }
  top_->ram_gnt = top_->ram_req && top_->done;
  const bool blocked = top_->mode_hold || bank_busy(cycle_);
  const bool mode_change = !in_reset_ && mode_req_track_ != track_ && !blocked;
  commit_take_ = !in_reset_ && top_->commit_req && !granted_before_ && track_ && !mode_change &&
                 !locked(cycle_) && !bank_busy(cycle_) && !soft_now_;
  track_next_ = in_reset_ ? false : mode_change ? mode_req_track_ : track_;
  acc_start_now_ = !in_reset_ && track_next_ && (!track_ || soft_now_ || commit_take_);
  if (acc_start_now_) {
    config_.log_windows = next_log_windows_;
    drive_config();
  }
  top_->commit_take = commit_take_;
  top_->acc_start = acc_start_now_;
  top_->eval();

  // Writes and reads that land at this edge
  bool shadow_write = false;
  unsigned write_kind = 0, write_lane = 0;
  int32_t write_value = 0;
  bool ram_write = false, ram_read = false;
  unsigned ram_lane = 0;
  bool product = false;
  int64_t product_value = 0;

  if (cycle_ >= trace_from_ && cycle_ <= trace_to_) {
    std::printf("trace %llu: done=%d commit_req=%d take=%d locked=%d soft=%d busy=%d hold=%d wr=%d rd=%d "
                "ram=%d mul=%d health=%08X %08X %08X events=%d%d%d%d\n",
                static_cast<unsigned long long>(cycle_), top_->done, top_->commit_req, commit_take_,
                locked(cycle_), soft_now_, top_->update_busy, top_->mode_hold, top_->wr_en, top_->rd_req,
                top_->ram_req, top_->mul_valid,
                static_cast<uint32_t>(get_field(top_->health, 0, 32)),
                static_cast<uint32_t>(get_field(top_->health, 32, 32)),
                static_cast<uint32_t>(get_field(top_->health, 64, 32)), top_->update_done_event,
                top_->converged_event, top_->diverged_event, top_->starved_event);
  }
  if (!in_reset_) {
    check_state();

    if (top_->wr_en) {
      const Expect& e = expect_;
      const bool open = (e.phase == Phase::kStarting || e.phase == Phase::kComputed) &&
                        cycle_ >= e.start && cycle_ <= e.shadow_until;
      if (!open) mismatch("shadow write", "none outside n_last + 48 .. n_last + commit delay - 1",
                          "wr_en high");
      write_kind = top_->wr_kind;
      write_lane = top_->wr_lane;
      if (write_kind >= static_cast<unsigned>(kCoefKinds)) {
        mismatch("shadow write kind", "0, 1 or 2", std::to_string(write_kind));
      }
      const int bits = tic::coef_bits(static_cast<tic::CoefKind>(write_kind));
      write_value = static_cast<int32_t>(sign_extend(top_->wr_data, bits));
      shadow_write = true;
      ++tally.shadow_writes;
    }

    const bool done = top_->done;
    if ((top_->ram_req || top_->mul_valid) && !done) {
      mismatch("lane RAM or multiplier request", "none while done is low",
               std::string(top_->ram_req ? "ram_req" : "mul_valid") + " high");
    }
    if (top_->ram_req && done) {
      ram_lane = top_->ram_lane;
      if (top_->ram_we) {
        ram_write = true;
        ++tally.ram_writes;
      } else {
        ram_read = true;
        ++tally.ram_reads;
      }
    }
    if (top_->mul_valid && done) {
      product = true;
      product_value = sign_extend(top_->mul_a, kMulBits) * sign_extend(top_->mul_b, kMulBits);
      ++tally.products;
    }
    if (top_->rd_req) ++(grant ? tally.bank_reads : tally.bank_refused);

    const EdgeInputs inputs{track_, track_next_, soft_now_, acc_start_now_, restore_now_, commit_take_};
    check_events(expect_clock(inputs));
  }

  // Edge
  if (ram_read) {
    ram_data_power_ = ram_power_[ram_lane];
    ram_data_pair_ = ram_pair_[ram_lane];
  }
  context_->timeInc(5);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(5);
  if (context_->gotError() && !in_reset_) {
    mismatch("bound checkers", "no assertion failure", "an assertion failed (message above)");
  }

  if (shadow_write) {
    tic::coef_field(shadow_, static_cast<tic::CoefKind>(write_kind))[write_lane] = write_value;
    written_[write_kind][write_lane] = true;
  }
  if (ram_write) {
    ram_power_[ram_lane] = top_->ram_wdata_power & mask(kPowerBits);
    ram_pair_[ram_lane] = sign_extend(top_->ram_wdata_pair, kPairBits);
  }
  ram_read_before_ = ram_read;
  products_[cycle_ % products_.size()] = Product{};
  if (product) products_[(cycle_ + 2) % products_.size()] = Product{true, product_value};

  // Bank: the commit loads offsets and gains at the end of a+1 and skews at
  // the end of a+4, and a soft reset reloads the shadow copy
  if (commit_take_) commit_taken_ = cycle_;
  if (commit_taken_ != kNever && cycle_ == commit_taken_ + 1) {
    active_.offset = shadow_.offset;
    active_.gain = shadow_.gain;
  }
  if (commit_taken_ != kNever && cycle_ == commit_taken_ + tic::kCommitWindowCycles) {
    active_.skew = shadow_.skew;
  }
  if (soft_now_ && bank_busy(cycle_)) fail("testbench placed a soft reset in a commit window");
  if (soft_now_) shadow_ = active_;
  granted_before_ = commit_take_;

  // Statistics engine: done from n_last + 42 until the next start or until
  // TRACK is left
  if (acc_start_now_) {
    acc_open_ = true;
    acc_start_ = cycle_;
    acc_last_ = kNever;
    acc_log_windows_ = config_.log_windows;
    done_flag_ = false;
  } else if (soft_now_ || !track_next_) {
    acc_open_ = false;
    acc_last_ = kNever;
    done_flag_ = false;
  } else if (acc_open_ && acc_last_ != kNever && cycle_ + 1 == acc_last_ + kDoneDelay) {
    done_flag_ = true;
    for (int lane = 0; lane < kLanes; ++lane) {
      ram_power_[lane] = sums_.power[lane];
      ram_pair_[lane] = sums_.pair[lane];
    }
  }
  track_ = track_next_;

  if (in_reset_) {
    --reset_left_;
    if (reset_left_ == 0) {
      expect_ = Expect{};
      acc_open_ = false;
      acc_last_ = kNever;
      done_flag_ = false;
      track_ = false;
      granted_before_ = false;
      commit_taken_ = kNever;
      shadow_ = active_;
    }
  }
  ++cycle_;
}

// Expected engine

uint32_t Bench::health_word(int loop) const {
  const Health& h = expect_.health[loop];
  uint32_t value = h.learned ? TIC_HEALTH_LEARNED : 0u;
  value |= (h.reason << TIC_HEALTH_REASON_LSB) & TIC_HEALTH_REASON_MASK;
  if (h.converged.flag) value |= TIC_HEALTH_CONVERGED;
  if (h.diverged.flag) value |= TIC_HEALTH_DIVERGED;
  if (h.clamped) value |= TIC_HEALTH_CLAMPED;
  value |= h.updates << TIC_HEALTH_UPDATES_LSB;
  value |= h.last_step << TIC_HEALTH_LAST_STEP_LSB;
  return value;
}

uint32_t Bench::gear_word() const {
  uint32_t value = 0;
  for (int loop = 0; loop < kLoops; ++loop) {
    value |= (expect_.gears[loop].k & mask(kGearBits)) << (kGearBits * loop);
  }
  return value;
}

void Bench::expect_commit() {
  Expect& e = expect_;
  ++e.update_count;
  for (int loop = 0; loop < kLoops; ++loop) {
    Health& h = e.health[loop];
    h.learned = e.result.learned[loop];
    h.reason = e.result.reason[loop];
    if (!h.learned) continue;
    h.updates = std::min(h.updates + 1, tic::kUpdatesMax);
    h.last_step = std::min(e.result.largest_step[loop], tic::kLastStepMax);
    h.clamped = e.result.clamped[loop];
    tic::advance_gear(e.gears[loop], e.config.step[loop]);
  }
  e.commit = cycle_;
  e.commit_end = cycle_ + tic::kCommitWindowCycles;
}

uint32_t Bench::expect_clock(const EdgeInputs& in) {
  Expect& e = expect_;
  const LoopConfig& live = config_.loop;
  uint32_t events = 0;

  // Starvation counter, with the limit as it stands
  if (in.soft_reset || in.started) {
    e.starve = 0;
  } else if (in.track) {
    ++e.starve;
    const uint64_t limit = live.starve_limit;
    if (limit != 0 && e.starve % tic::kStarveUnit == 0 && e.starve / tic::kStarveUnit >= limit) {
      events |= kEventStarved;
      e.starve = 0;
    }
  }

  // The commit takes effect in the first cycle from n_last + commit delay
  // without the snapshot lock, unless a soft reset acts at its end
  const bool due = e.phase == Phase::kComputed && cycle_ >= e.n_last + tic::kLoopCommitDelay &&
                   !locked(cycle_) && !in.soft_reset;
  if (due != in.commit) {
    mismatch("commit", due ? "taken in this cycle" : "not taken in this cycle",
             std::string("commit_req ") + (top_->commit_req ? "high" : "low") +
                 (in.commit ? ", taken" : ", not taken"));
  }

  if (in.soft_reset) {
    if (e.phase == Phase::kStarting || e.phase == Phase::kComputed) {
      e.shadow_until = std::min(e.shadow_until, cycle_);
    }
    e.phase = Phase::kIdle;
    e.health = {};
    e.gears = {};
    e.lfsr = tic::kDitherSeed;
    e.update_count = 0;
    e.starve = 0;
    return events;
  }

  if (in.restore) {
    for (int loop = 0; loop < kLoops; ++loop) e.gears[loop] = tic::restored_gear(live.step[loop]);
  }
  if (in.track && !in.track_next) {
    for (Health& h : e.health) {
      h.learned = false;
      h.reason = tic::kReasonMode;
    }
  }

  switch (e.phase) {
    case Phase::kIdle:
      if (acc_open_ && acc_last_ != kNever && in.track_next &&
          cycle_ + 1 >= acc_last_ + tic::kUpdateStartDelay) {
        e.phase = Phase::kStarting;
        e.n_last = acc_last_;
        e.start = cycle_ + 1;
        e.shadow_until = acc_last_ + tic::kLoopCommitDelay - 1;
        e.wait_from = kNever;
        e.commit = kNever;
      }
      break;
    case Phase::kStarting:
      e.lfsr_start = e.lfsr;
      e.result = tic::compute_update(sums_, acc_log_windows_, live, active_, e.gears, e.update_count,
                                     e.lfsr);
      e.config = live;
      e.phase = Phase::kComputed;
      break;
    case Phase::kComputed:
      // Every field as read in its named cycle of the update, and the
      // results again once the skew loop's fields are in
      if (cycle_ - e.start <= tic::kReadMonitors) tic::read_config(e.config, live, cycle_ - e.start);
      if (cycle_ - e.start == tic::kReadStep[2]) {
        e.lfsr = e.lfsr_start;
        e.result = tic::compute_update(sums_, acc_log_windows_, e.config, active_, e.gears, e.update_count,
                                       e.lfsr);
      }
      if (in.commit) {
        expect_commit();
        events |= kEventDone;
        for (int loop = 0; loop < kLoops; ++loop) {
          Health& h = e.health[loop];
          if (!h.learned) continue;
          const uint32_t largest = e.result.largest_step[loop];
          if (tic::monitor_update(h.converged, largest < e.config.conv_threshold,
                                  e.config.conv_count)) {
            events |= 1u << (kEventConvergedLsb + loop);
          }
          if (tic::monitor_update(h.diverged, largest > e.config.div_threshold || h.clamped,
                                  e.config.div_count)) {
            events |= 1u << (kEventDivergedLsb + loop);
          }
        }
        e.phase = Phase::kCommitting;
      } else if (cycle_ == e.n_last + tic::kLoopCommitDelay) {
        for (Health& h : e.health) h.reason = tic::kReasonSnapshotLock;
        e.wait_from = cycle_ + 1;
      }
      break;
    case Phase::kCommitting:
      if (cycle_ >= e.commit_end) e.phase = Phase::kIdle;
      break;
  }
  return events;
}

// Checks

void Bench::check_state() {
  const Expect& e = expect_;

  // The one cycle in which a commit starts to wait may or may not show
  // REASON 9 already
  const bool reason_open = e.phase == Phase::kComputed &&
                           cycle_ == e.n_last + tic::kLoopCommitDelay && !commit_take_ &&
                           !soft_now_;
  for (int loop = 0; loop < kLoops; ++loop) {
    const uint32_t seen = static_cast<uint32_t>(get_field(top_->health, kHealthBits * loop, kHealthBits));
    uint32_t expected = health_word(loop);
    uint32_t compared = seen;
    if (reason_open) {
      expected &= ~TIC_HEALTH_REASON_MASK;
      compared &= ~TIC_HEALTH_REASON_MASK;
    }
    if (compared != expected) {
      mismatch(std::string("HEALTH of the ") + kKindName[loop] + " loop", hex(expected), hex(seen));
    }
  }
  if (top_->update_count != e.update_count) {
    mismatch("UPDATE_COUNT", std::to_string(e.update_count), std::to_string(top_->update_count));
  }
  if (top_->gear != gear_word()) mismatch("GEAR", hex(gear_word()), hex(top_->gear));

  const bool busy = e.phase != Phase::kIdle;
  if (static_cast<bool>(top_->update_busy) != busy) {
    mismatch("update_busy", busy ? "1" : "0", top_->update_busy ? "1" : "0");
  }
  const bool hold_needed = e.phase == Phase::kStarting || e.phase == Phase::kComputed ||
                           (e.phase == Phase::kCommitting && cycle_ == e.commit);
  if (hold_needed && !top_->mode_hold) mismatch("mode_hold", "1 from n_last + 48 to a", "0");
  if (!busy && top_->mode_hold) mismatch("mode_hold", "0 outside an update", "1");

  const bool request_due = e.phase == Phase::kComputed && cycle_ >= e.n_last + tic::kLoopCommitDelay;
  const bool request_free = e.phase == Phase::kCommitting && cycle_ > e.commit;
  if (!request_free && static_cast<bool>(top_->commit_req) != request_due) {
    mismatch("commit_req", request_due ? "1 from n_last + commit delay until taken" : "0",
             top_->commit_req ? "1" : "0");
  }

  if (e.phase == Phase::kComputed && cycle_ == e.n_last + tic::kLoopCommitDelay && !shadow_checked_) {
    check_shadow();
  }
}

void Bench::check_shadow() {
  shadow_checked_ = true;
  for (int kind = 0; kind < kCoefKinds; ++kind) {
    const auto coef = static_cast<tic::CoefKind>(kind);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int32_t expected = tic::coef_field(expect_.result.next, coef)[lane];
      const int32_t seen = tic::coef_field(shadow_, coef)[lane];
      const std::string what = std::string("shadow ") + kKindName[kind] + "[" + std::to_string(lane) + "]";
      if (!written_[kind][lane]) mismatch(what, "written during the update", "never written");
      if (seen != expected) mismatch(what, std::to_string(expected), std::to_string(seen));
    }
  }
}

void Bench::check_events(uint32_t expected) {
  uint32_t seen = top_->update_done_event ? kEventDone : 0u;
  seen |= (top_->converged_event & 0x7u) << kEventConvergedLsb;
  seen |= (top_->diverged_event & 0x7u) << kEventDivergedLsb;
  if (top_->starved_event) seen |= kEventStarved;
  if (seen != expected) {
    auto text = [](uint32_t bits) {
      char buffer[96];
      std::snprintf(buffer, sizeof buffer, "update_done=%u converged=%u%u%u diverged=%u%u%u starved=%u",
                    bits & 1u, (bits >> 3) & 1u, (bits >> 2) & 1u, (bits >> 1) & 1u,
                    (bits >> 6) & 1u, (bits >> 5) & 1u, (bits >> 4) & 1u, (bits >> 7) & 1u);
      return std::string(buffer);
    };
    mismatch("events (loop bits 2..0)", text(expected), text(seen));
  }
  if (expected & kEventConvergedMask) ++tally.converged_events;
  if (expected & kEventDivergedMask) ++tally.diverged_events;
  if (expected & kEventStarved) ++tally.starved_events;
}

std::string Bench::where() const {
  std::string text = "cycle " + std::to_string(cycle_);
  if (in_update_) {
    text += ", update " + std::to_string(update_index_);
    if (cycle_ >= update_n_last_) text += " (n_last + " + std::to_string(cycle_ - update_n_last_) + ")";
    else text += " (n_last - " + std::to_string(update_n_last_ - cycle_) + ")";
  }
  return text;
}

std::string Bench::case_text() const {
  if (!in_update_ || plan_ == nullptr) return "";
  const Plan& plan = *plan_;
  const StatSums& s = sums_;
  std::ostringstream text;
  text << "  case: update " << update_index_ << " (" << plan.kind << "), W=" << acc_log_windows_
       << ", n_last=" << update_n_last_ << "\n";
  text << "    P: " << wide_lanes_text(s.power) << "\n";
  text << "    R: " << wide_lanes_text(s.pair) << "\n";
  text << "    M: " << wide_lanes_text(s.lane_sum) << "\n";
  text << "    C=" << s.count << " CL=" << s.clip << " J=" << s.blocks << " BS=" << s.block_sum
       << " BQ=" << s.block_square << "\n";
  text << "  configuration at the start:\n" << config_text(expect_.config);
  text << "  active set:\n" << set_text(active_);
  if (expect_.phase == Phase::kComputed || expect_.phase == Phase::kCommitting) {
    const UpdateResult& r = expect_.result;
    text << "  expected: reasons " << r.reason[0] << " " << r.reason[1] << " " << r.reason[2]
         << ", largest steps " << r.largest_step[0] << " " << r.largest_step[1] << " "
         << r.largest_step[2] << ", clamped " << r.clamped[0] << r.clamped[1] << r.clamped[2]
         << "\n"
         << set_text(r.next);
    text << "  shadow seen:\n" << set_text(shadow_);
  }
  return text.str();
}

void Bench::mismatch(const std::string& what, const std::string& expected,
                     const std::string& seen) const {
  fail(where() + ": " + what + ": expected " + expected + ", seen " + seen + "\n" + case_text());
}

// One update

Outcome Bench::run_update(const Plan& plan) {
  if (!accumulating()) fail("testbench ran an update without an accumulation in progress");
  plan_ = &plan;
  ++update_index_;
  in_update_ = true;
  shadow_checked_ = false;

  Outcome outcome;
  const uint64_t n_last = std::max(cycle_, acc_start_ + plan.gap);
  outcome.n_last = n_last;
  update_n_last_ = n_last;
  acc_last_ = n_last;
  sums_ = plan.sums;

  // Configuration of the update at a random cycle before it starts
  const uint64_t start = n_last + tic::kUpdateStartDelay;
  const LoopConfig config = plan.config;
  at(uniform(cycle_, start - 1), [this, config] { config_.loop = config; });
  if (plan.log_windows_change) {
    at(uniform(cycle_, start - 1), [this] {
      config_.log_windows = static_cast<uint32_t>(uniform(kLogWindowsMin, kLogWindowsMax));
    });
  }
  const bool new_active = plan.new_active;
  const CoefSet active = plan.active;
  at(start - 1, [this, new_active, active] {
    if (new_active) active_ = active;
    for (int kind = 0; kind < kCoefKinds; ++kind) {
      const int bits = tic::coef_bits(static_cast<tic::CoefKind>(kind));
      for (int lane = 0; lane < kLanes; ++lane) {
        tic::coef_field(shadow_, static_cast<tic::CoefKind>(kind))[lane] =
            static_cast<int32_t>(sign_extend(rng(), bits));
        written_[kind][lane] = false;
      }
    }
  });
  if (plan.config_changes) {
    const uint64_t count = uniform(1, 4);
    for (uint64_t k = 0; k < count; ++k) {
      at(uniform(start + 1, n_last + tic::kLoopCommitDelay + 8), [this] {
        LoopConfig& c = config_.loop;
        c.loop_enable = static_cast<uint32_t>(uniform(0, 7));
        for (auto& step : c.step) {
          step.shift_start = static_cast<uint32_t>(uniform(0, 31));
          step.shift_final = static_cast<uint32_t>(uniform(0, 31));
          step.gear_updates = static_cast<uint32_t>(uniform(0, 255));
          step.leak_shift = static_cast<uint32_t>(uniform(0, 31));
          step.step_max = static_cast<uint32_t>(uniform(0, 65535));
        }
        c.power_floor = static_cast<uint32_t>(uniform(0, 0xFFFFFF));
        c.clip_shift = static_cast<uint32_t>(uniform(0, 31));
        c.spread_shift = static_cast<uint32_t>(uniform(0, 31));
        c.nyquist_shift = static_cast<uint32_t>(uniform(0, 31));
        c.dc_shift = static_cast<uint32_t>(uniform(0, 24));
        c.conc_shift = static_cast<uint32_t>(uniform(0, 31));
        c.conv_threshold = static_cast<uint32_t>(uniform(0, 65535));
        c.conv_count = static_cast<uint32_t>(uniform(0, 255));
        c.div_threshold = static_cast<uint32_t>(uniform(0, 65535));
        c.div_count = static_cast<uint32_t>(uniform(0, 255));
      });
    }
  }
  uint64_t deadline = n_last + tic::kLoopCommitDelay + 16;
  if (plan.soft_reset != kNever) soft_reset_at(n_last + plan.soft_reset);
  if (plan.lock_from != kNever) {
    lock(n_last + plan.lock_from, plan.lock_cycles);
    deadline = std::max(deadline, n_last + plan.lock_from + plan.lock_cycles + 16);
  }
  if (plan.leave_track != kNever) {
    at(n_last + plan.leave_track, [this] { request_track(false); });
  }

  ++tally.updates;
  bool waited = false;
  while (true) {
    step();
    const uint64_t stepped = cycle_ - 1;
    if (expect_.wait_from == stepped + 1 && expect_.n_last == n_last) waited = true;
    if (commit_take_) {
      outcome.committed = true;
      outcome.commit = stepped;
      outcome.result = expect_.result;
    }
    if (soft_now_ && !outcome.committed) {
      outcome.discarded = true;
      if (expect_.n_last == n_last && stepped == n_last + tic::kLoopCommitDelay) {
        ++tally.commit_soft_resets;
      }
      ++tally.soft_resets;
      break;
    }
    if (!acc_open_ && !outcome.committed) {
      outcome.discarded = true;
      break;
    }
    if (outcome.committed && expect_.phase == Phase::kIdle) break;
    if (cycle_ > deadline) {
      mismatch("update", "committed by cycle " + std::to_string(deadline), "no commit (watchdog)");
    }
  }

  if (outcome.committed) {
    ++tally.commits;
    if (waited) ++tally.lock_waits;
    for (int loop = 0; loop < kLoops; ++loop) {
      ++tally.reasons[loop][std::min<uint32_t>(outcome.result.reason[loop], 9)];
      if (outcome.result.learned[loop] && outcome.result.clamped[loop]) ++tally.clamped;
      const LoopConfig::Step& step = expect_.config.step[loop];
      if (outcome.result.learned[loop]) {
        if (expect_.health[loop].updates == tic::kUpdatesMax) ++tally.updates_saturated;
        if (outcome.result.largest_step[loop] > tic::kLastStepMax) ++tally.last_step_saturated;
        if (tic::loop_shift(step, expect_.gears[loop]) > 16) ++tally.big_shift;
        if (step.gear_updates == 0) ++tally.gear_zero;
        if (step.leak_shift != 0) ++tally.leak;
        if (expect_.health[loop].converged.run == tic::kMonitorRunMax) ++tally.conv_count_255;
        if (expect_.health[loop].diverged.run == tic::kMonitorRunMax) ++tally.div_count_255;
      }
    }
  } else {
    ++tally.discarded;
  }
  in_update_ = false;
  plan_ = nullptr;
  return outcome;
}

}  // namespace loopunit
