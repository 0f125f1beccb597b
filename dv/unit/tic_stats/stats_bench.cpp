#include "stats_bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vtic_stats_unit.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace stats {

namespace {

using testbench::get_field;
using testbench::put_field;

constexpr int kRamBits = kPowerBits + kPairBits;

// A read of a RAM word may wait for the port, but not through this many
// cycles in which neither a window nor the loop can be using it
constexpr uint64_t kQuietLimit = 8;

// Flop registers may be taken up to this many cycles before the request
constexpr uint64_t kFlopLead = 3;

LaneStat products(const Samples& v, int lane) {
  LaneStat stat;
  stat.power = static_cast<uint64_t>(int64_t{v[lane]} * v[lane]);
  stat.pair = int64_t{v[lane]} * v[lane + 1];
  return stat;
}

std::string part_name(unsigned part) {
  static const char* const names[] = {"P_LOW", "P_HIGH", "R_LOW", "R_HIGH"};
  return names[part];
}

std::string index_name(unsigned index) {
  if (index < kIndexLaneSum) {
    return "STAT_" + part_name(index % 4) + "[" + std::to_string(index / 4) + "]";
  }
  if (index < kIndexCount) return "STAT_M[" + std::to_string(index - kIndexLaneSum) + "]";
  static const char* const names[] = {"STAT_COUNT",    "STAT_CLIP",         "STAT_CONC_BLOCKS",
                                      "STAT_CONC_SUM", "STAT_CONC_SQ_LOW", "STAT_CONC_SQ_HIGH"};
  return names[index - kIndexCount];
}

}  // namespace

uint32_t LaneStat::word(unsigned part) const {
  switch (part) {
    case 0:
      return static_cast<uint32_t>(power);
    case 1:
      return static_cast<uint32_t>(power >> 32) & 0xFFu;
    case 2:
      return static_cast<uint32_t>(static_cast<uint64_t>(pair));
    default:
      return static_cast<uint32_t>(static_cast<uint64_t>(pair >> 32));
  }
}

std::string LaneStat::text() const {
  return "P=" + std::to_string(power) + " R=" + std::to_string(pair);
}

uint32_t FlopRegs::word(unsigned index) const {
  if (index >= kIndexLaneSum && index < kIndexCount) {
    return static_cast<uint32_t>(lane_sum[index - kIndexLaneSum]);
  }
  switch (index) {
    case kIndexCount:
      return static_cast<uint32_t>(count);
    case kIndexClip:
      return static_cast<uint32_t>(clip);
    case kIndexConcBlocks:
      return static_cast<uint32_t>(conc_blocks);
    case kIndexConcSum:
      return static_cast<uint32_t>(conc_sum);
    case kIndexConcSquareLow:
      return static_cast<uint32_t>(conc_square);
    default:
      return static_cast<uint32_t>(conc_square >> 32);
  }
}

Bench::Bench(const Options& options_in)
    : options(options_in), rng(options_in.seed), context_(new VerilatedContext) {
  // Random initial state of every register and RAM word, tied to the seed
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);
  context_->fatalOnError(false);
  if (options.argc > 0) context_->commandArgs(options.argc, options.argv);
  limit_ = options.number("limit", 8'000'000);

  top_.reset(new Vtic_stats_unit(context_.get()));
  for (int k = 0; k < kSamples; ++k) held_[k] = random_sample(kTapLimit);
  sample16_out_ = held_[kSamples - 1];
  flops_ = random_flop_regs();
  flop_history_.emplace_back(0, flops_);
  for (auto& lane : stamps_) lane.push_back(Stamp{});
  reset_now_ = true;
  apply();
  top_->clk = 0;
  top_->eval();
}

Bench::~Bench() {
  if (!finished_) top_->final();

  // A failed test writes its counts too, to the file named by
  // +verilator+coverage+file+
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

void Bench::finish() {
  finished_ = true;
  top_->final();
  if (context_->gotError()) fail("RTL checker failed at the end of the run (message above)");
}

uint64_t Bench::uniform(uint64_t low, uint64_t high) {
  return std::uniform_int_distribution<uint64_t>(low, high)(rng);
}

int64_t Bench::uniform_signed(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

bool Bench::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

// Samples as the capture delivers them: full range, the extremes, the level
// the capture saturates at, and small values
int Bench::random_sample(int level) {
  switch (uniform(0, 9)) {
    case 0:
      return kTapLimit;
    case 1:
      return -kTapLimit;
    case 2:
      return level;
    case 3:
      return -level;
    case 4:
      return static_cast<int>(uniform_signed(-3, 3));
    case 5:
      return static_cast<int>(uniform_signed(-level, level));
    default:
      return static_cast<int>(uniform_signed(-kTapLimit, kTapLimit));
  }
}

Samples Bench::random_window(int level) {
  Samples samples;
  for (int& sample : samples) sample = random_sample(level);
  return samples;
}

FlopRegs Bench::random_flop_regs() {
  auto pick = [this](int bits, bool is_signed) -> int64_t {
    const int64_t low = is_signed ? -(int64_t{1} << (bits - 1)) : 0;
    const int64_t high = is_signed ? (int64_t{1} << (bits - 1)) - 1 : (int64_t{1} << bits) - 1;
    switch (uniform(0, 5)) {
      case 0:
        return low;
      case 1:
        return high;
      case 2:
        return is_signed ? -1 : 1;
      default:
        return uniform_signed(low, high);
    }
  };
  FlopRegs regs;
  for (int64_t& sum : regs.lane_sum) sum = pick(kLaneSumBits, true);
  for (int& carry : regs.lane_carry) carry = static_cast<int>(uniform_signed(-1, 1));
  regs.count = static_cast<uint64_t>(pick(kCountBits, false));
  regs.clip = static_cast<uint64_t>(pick(kClipBits, false));
  regs.conc_blocks = static_cast<uint64_t>(pick(kConcBlockBits, false));
  regs.conc_sum = pick(kConcSumBits, true);
  regs.conc_square = static_cast<uint64_t>(pick(kConcSquareBits, false));
  return regs;
}

// Sequencer

void Bench::reset(uint64_t cycles) {
  reset_left_ = cycles;
  host_queue_.clear();
  loop_queue_.clear();
  random_read_rate_ = 0.0;
  window_pending_ = false;
  acc_start_ = false;
  soft_reset_ = false;
  track_ = false;
  track_next_ = false;
  step(cycles);
}

void Bench::start_accumulation() {
  acc_start_ = true;
  track_next_ = true;
}

void Bench::soft_reset(bool track_after) {
  soft_reset_ = true;
  acc_start_ = track_after;
  track_next_ = track_after;
}

void Bench::leave_track() {
  track_ = false;
  track_next_ = false;
}

void Bench::send_window(const Samples& samples, bool first, bool last) {
  window_pending_ = true;
  window_next_ = samples;
  first_next_ = first;
  last_next_ = last;
}

// Host reads

void Bench::host_read(unsigned index) {
  if (index > kIndexLast) fail("testbench asked for an unmapped statistics word");
  host_queue_.push_back(index);
}

void Bench::wait_host_idle(uint64_t limit) {
  const uint64_t until = cycle_ + limit;
  while (!host_idle()) {
    if (cycle_ >= until) {
      fail("host read of " + index_name(host_index_) + " requested in cycle " +
           std::to_string(host_request_) + " still without ack in cycle " + std::to_string(cycle_));
    }
    step();
  }
}

void Bench::set_random_reads(double rate, bool lanes_only) {
  random_read_rate_ = rate;
  random_lanes_only_ = lanes_only;
}

// Flop registers

void Bench::set_flop_regs(const FlopRegs& regs) {
  flops_ = regs;
  flop_history_.emplace_back(cycle_, regs);
}

void Bench::set_random_flop_changes(double rate) { flop_change_rate_ = rate; }

// Loop engine

void Bench::loop_request(const LoopRequest& request) { loop_queue_.push_back(request); }

void Bench::wait_loop_idle(uint64_t limit) {
  const uint64_t until = cycle_ + limit;
  while (!loop_queue_.empty() || !loop_reads_.empty() || !products_.empty()) {
    if (cycle_ >= until) fail("loop requests not done after " + std::to_string(limit) + " cycles");
    step();
  }
}

void Bench::wait_done(uint64_t limit) {
  const uint64_t until = cycle_ + limit;
  while (!done_seen_) {
    if (cycle_ >= until) {
      fail("done still low in cycle " + std::to_string(cycle_) + ", last window pulse in cycle " +
           std::to_string(last_window_start_));
    }
    step();
  }
}

void Bench::check_final_sums(const std::string& label) {
  if (last_window_start_ == kNever) fail("testbench checked sums without a last window");

  // Loop port from the first cycle of done, lanes in random order
  if (!loop_idle()) fail("testbench queued loop requests before done");
  std::array<unsigned, kLanes> order;
  for (unsigned lane = 0; lane < kLanes; ++lane) order[lane] = lane;
  std::shuffle(order.begin(), order.end(), rng);
  for (unsigned lane : order) {
    if (stamps_[lane].back().value != reference_[lane]) {
      fail("testbench lost track of lane " + std::to_string(lane));
    }
    LoopRequest request;
    request.op = LoopOp::kRead;
    request.lane = lane;
    loop_request(request);
  }
  const uint64_t reads_before = loop_reads_checked_;
  wait_done(kWrittenBy + 2 + (cycle_ < last_window_start_ ? last_window_start_ - cycle_ : 0));
  wait_loop_idle(1000);
  if (loop_reads_checked_ != reads_before + kLanes) fail("loop port reads went missing");

  // Host port, every word of every lane
  while (cycle_ < last_window_start_ + kWrittenBy) step();
  std::array<unsigned, 4 * kLanes> words;
  for (unsigned index = 0; index < words.size(); ++index) words[index] = index;
  std::shuffle(words.begin(), words.end(), rng);
  const size_t first_read = host_log_.size();
  for (unsigned index : words) host_read(index);
  wait_host_idle(20000);
  for (size_t k = first_read; k < host_log_.size(); ++k) {
    const HostRead& read = host_log_[k];
    if (read.index >= kIndexLaneSum) continue;
    const LaneStat& expected = reference_[read.index / 4];
    if (read.value != expected.word(read.index % 4)) {
      fail(label + ": " + index_name(read.index) + " after " + std::to_string(windows_sent()) +
           " windows: expected " + hex(expected.word(read.index % 4)) + " (" + expected.text() +
           "), seen " + hex(read.value));
    }
  }
}

// Cycle loop

void Bench::step() {
  if (cycle_ >= limit_) {
    fail("watchdog: test still running after " + std::to_string(limit_) + " cycles");
  }

  reset_now_ = reset_left_ > 0;
  if (reset_now_) --reset_left_;
  drive_window();
  drive_host();
  drive_flops();
  apply();
  top_->clk = 0;
  top_->eval();

  // The loop engine may act on done in the cycle it rises
  drive_loop();
  apply_loop();
  top_->eval();
  context_->timeInc(1);

  sample_outputs();
  check_cycle();
  record_events();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) {
    fail("cycle " + std::to_string(cycle_) + ": RTL checker assertion failed (message above)");
  }
  if (context_->gotFinish()) fail("cycle " + std::to_string(cycle_) + ": the RTL called $finish");

  ++cycle_;
  acc_start_ = false;
  soft_reset_ = false;
  track_ = track_next_;
  if (host_idle()) prune_stamps();
}

void Bench::step(uint64_t count) {
  for (uint64_t k = 0; k < count; ++k) step();
}

// Samples 0..15 are held from the pulse until the next one, sample 16 from
// the cycle after. Sample 16 is driven with noise in the pulse cycle.
void Bench::drive_window() {
  window_start_ = false;
  if (sample16_pending_) {
    held_[kLanes] = sample16_next_;
    sample16_pending_ = false;
  }
  sample16_out_ = held_[kLanes];
  if (reset_now_) window_pending_ = false;
  if (!window_pending_) return;

  window_pending_ = false;
  window_start_ = true;
  window_first_ = first_next_;
  window_last_ = last_next_;
  for (int k = 0; k < kLanes; ++k) held_[k] = window_next_[k];
  sample16_next_ = window_next_[kLanes];
  sample16_pending_ = true;
  sample16_out_ = static_cast<int>(uniform_signed(-4096, 4095));
}

void Bench::drive_host() {
  if (reset_now_) {
    host_busy_ = false;
    host_gap_ = 0;
    return;
  }
  if (host_busy_) return;
  if (host_gap_ > 0) {
    --host_gap_;
    return;
  }
  if (host_queue_.empty() && random_read_rate_ > 0.0 && chance(random_read_rate_)) {
    const unsigned last = random_lanes_only_ ? kIndexLaneSum - 1 : kIndexLast;
    host_queue_.push_back(static_cast<unsigned>(uniform(0, last)));
  }
  if (host_queue_.empty()) return;
  host_index_ = host_queue_.front();
  host_queue_.pop_front();
  host_busy_ = true;
  host_request_ = cycle_;
  host_quiet_ = 0;
}

void Bench::drive_loop() {
  loop_active_ = false;
  mul_now_ = false;
  if (reset_now_ || !top_->loop_done) return;
  if (!loop_queue_.empty() && loop_queue_.front().op != LoopOp::kMultiply) {
    loop_now_ = loop_queue_.front();
    loop_queue_.pop_front();
    loop_active_ = true;
  }
  if (!loop_queue_.empty() && loop_queue_.front().op == LoopOp::kMultiply) {
    const LoopRequest request = loop_queue_.front();
    loop_queue_.pop_front();
    mul_now_ = true;
    products_.push_back(PendingProduct{cycle_, request.a, request.b});
  }
}

void Bench::drive_flops() {
  if (flop_change_rate_ > 0.0 && chance(flop_change_rate_)) set_flop_regs(random_flop_regs());
  while (flop_history_.size() > 2 && flop_history_[1].first + 64 < cycle_ &&
         (!host_busy_ || flop_history_[1].first + kFlopLead <= host_request_)) {
    flop_history_.pop_front();
  }
}

void Bench::apply() {
  Vtic_stats_unit& top = *top_;
  top.rst_n = !reset_now_;
  top.track = track_ && !reset_now_;
  top.soft_reset = soft_reset_;
  top.acc_start = acc_start_;

  top.window_start = window_start_;
  top.window_first = window_first_;
  top.window_last = window_last_;
  for (int k = 0; k < kLanes; ++k) {
    put_field(top.window_sample, kTapBits * k, kTapBits, static_cast<uint64_t>(held_[k]));
  }
  put_field(top.window_sample, kTapBits * kLanes, kTapBits, static_cast<uint64_t>(sample16_out_));

  uint32_t carries = 0;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t carry = flops_.lane_carry[k];
    put_field(top.lane_sum, kLaneSumBits * k, kLaneSumBits,
              static_cast<uint64_t>(flops_.lane_sum[k] - carry * (int64_t{1} << kLaneLowBits)));
    carries |= (static_cast<uint32_t>(carry) & 3u) << (kLaneCarryBits * k);
  }
  top.lane_carry = carries;
  top.word_count = static_cast<uint32_t>(flops_.count);
  top.clip_count = static_cast<uint32_t>(flops_.clip);
  top.conc_blocks = static_cast<uint32_t>(flops_.conc_blocks);
  top.conc_sum = static_cast<uint32_t>(flops_.conc_sum) & static_cast<uint32_t>(mask(kConcSumBits));
  top.conc_square = flops_.conc_square;

  top.rd_req = host_busy_;
  top.rd_index = host_busy_ ? host_index_ : static_cast<uint32_t>(uniform(0, 127));
}

// Loop requests carry noise whenever they are not valid
void Bench::apply_loop() {
  Vtic_stats_unit& top = *top_;
  top.loop_ram_req = loop_active_;
  top.loop_ram_we = loop_active_ ? loop_now_.op == LoopOp::kWrite : chance(0.5);
  top.loop_ram_lane = loop_active_ ? loop_now_.lane : static_cast<uint32_t>(uniform(0, 15));
  LaneStat data = loop_now_.data;
  if (!loop_active_ || loop_now_.op != LoopOp::kWrite) {
    data.power = uniform(0, mask(kPowerBits));
    data.pair = sign_extend(uniform(0, mask(kPairBits)), kPairBits);
  }
  put_field(top.loop_ram_wdata, 0, kPowerBits, data.power);
  put_field(top.loop_ram_wdata, kPowerBits, kPairBits, static_cast<uint64_t>(data.pair));
  top.loop_mul_valid = mul_now_;
  const int64_t a = mul_now_ ? products_.back().a : uniform_signed(-8192, 8191);
  const int64_t b = mul_now_ ? products_.back().b : uniform_signed(-8192, 8191);
  top.loop_mul_a = static_cast<uint32_t>(a) & static_cast<uint32_t>(mask(kMulBits));
  top.loop_mul_b = static_cast<uint32_t>(b) & static_cast<uint32_t>(mask(kMulBits));
}

void Bench::sample_outputs() {
  done_seen_ = top_->loop_done;
  window_count_seen_ = top_->window_count;
  ack_seen_ = top_->rd_ack;
  rdata_seen_ = top_->rd_rdata;
  gnt_seen_ = top_->loop_ram_gnt;
}

void Bench::check_cycle() {
  if (reset_now_) return;
  check_host_ack();
  check_loop();
  check_done();
  check_window_count();
}

void Bench::check_host_ack() {
  const std::string at = "cycle " + std::to_string(cycle_) + ": ";
  if (ack_seen_ && !host_busy_) fail(at + "stat_rd ack while req is low");
  if (!host_busy_) return;

  if (ack_seen_) {
    if (host_index_ < kIndexLaneSum && cycle_ == host_request_) {
      fail(at + index_name(host_index_) + " acknowledged in the request's first cycle, "
                "before the lane RAM could be read");
    }
    HostRead read{host_index_, host_request_, cycle_, rdata_seen_};
    host_log_.push_back(read);
    host_busy_ = false;
    host_gap_ = 1 + uniform(0, 3);
    check_host_value(read);
    return;
  }

  const bool port_quiet = cycle_ > port_busy_until_ && !loop_active_;
  if (port_quiet && ++host_quiet_ > kQuietLimit) {
    fail(at + "read of " + index_name(host_index_) + " requested in cycle " +
         std::to_string(host_request_) + " got no ack through " + std::to_string(kQuietLimit) +
         " cycles with no window in flight and no loop request");
  }
}

void Bench::check_host_value(const HostRead& read) {
  std::ostringstream text;
  text << "cycle " << read.ack << ": " << index_name(read.index) << " read (request in cycle "
       << read.request << ") returned " << hex(read.value) << ", expected ";

  if (read.index < kIndexLaneSum) {
    if (!sums_known_) return;
    const std::vector<Stamp>& lane = stamps_[read.index / 4];
    const unsigned part = read.index % 4;

    // A value may be seen if it could have been written by the ack and no
    // later value was certainly in place at the request
    uint64_t later_certain = kNever;
    std::vector<std::string> allowed;
    size_t candidates = 0;
    bool matched = false;
    bool matched_newest = false;
    for (size_t j = lane.size(); j-- > 0;) {
      const Stamp& stamp = lane[j];
      if (later_certain > read.request && stamp.earliest <= read.ack) {
        ++candidates;
        if (stamp.value.word(part) == read.value && !matched) {
          matched = true;
          matched_newest = candidates == 1;
        }
        if (allowed.size() < 6) allowed.push_back(hex(stamp.value.word(part)));
      }
      later_certain = std::min(later_certain, stamp.certain);
    }
    if (matched) {
      ++host_reads_checked_;
      if (candidates > 1) ++reads_in_flight_;
      if (!matched_newest) ++reads_older_state_;
      return;
    }
    text << (allowed.size() > 1 ? "one of" : "");
    for (const std::string& value : allowed) text << " " << value;
    if (allowed.empty()) text << "(no consistent state)";
    fail(text.str());
  }

  // Flop registers: any value driven from kFlopLead cycles before the request
  const uint64_t from = read.request >= kFlopLead ? read.request - kFlopLead : 0;
  std::vector<std::string> allowed;
  for (size_t j = 0; j < flop_history_.size(); ++j) {
    const uint64_t begin = flop_history_[j].first;
    const uint64_t end = j + 1 < flop_history_.size() ? flop_history_[j + 1].first : kNever;
    if (end <= from || begin > read.ack) continue;
    const uint32_t value = flop_history_[j].second.word(read.index);
    if (value == read.value) {
      ++host_reads_checked_;
      return;
    }
    if (allowed.size() < 6) allowed.push_back(hex(value));
  }
  text << (allowed.size() > 1 ? "one of" : "");
  for (const std::string& value : allowed) text << " " << value;
  fail(text.str());
}

void Bench::check_loop() {
  const std::string at = "cycle " + std::to_string(cycle_) + ": ";
  if (loop_active_ && !gnt_seen_) {
    fail(at + "loop RAM request for lane " + std::to_string(loop_now_.lane) +
         " while done is high, expected ram_gnt in the same cycle, seen low");
  }
  if (gnt_seen_ && !loop_active_) fail(at + "ram_gnt high without a loop RAM request");
  if (loop_active_ && loop_now_.op == LoopOp::kRead) {
    const LaneStat& expected = stamps_[loop_now_.lane].back().value;
    loop_reads_.push_back(PendingRead{cycle_ + 1, loop_now_.lane, expected});
  }

  while (!loop_reads_.empty() && loop_reads_.front().cycle == cycle_) {
    const PendingRead& read = loop_reads_.front();
    LaneStat seen;
    seen.power = get_field(top_->loop_ram_rdata, 0, kPowerBits);
    seen.pair = sign_extend(get_field(top_->loop_ram_rdata, kPowerBits, kPairBits), kPairBits);
    if (seen != read.expected) {
      fail(at + "loop RAM read of lane " + std::to_string(read.lane) + " in cycle " +
           std::to_string(read.cycle - 1) + ": expected " + read.expected.text() + ", seen " +
           seen.text());
    }
    ++loop_reads_checked_;
    loop_reads_.pop_front();
  }

  while (!products_.empty() && products_.front().cycle + 2 <= cycle_) {
    const PendingProduct& product = products_.front();
    if (product.cycle + 2 == cycle_) {
      const int64_t expected = product.a * product.b;
      const int64_t seen = sign_extend(top_->loop_mul_product, kProductBits);
      if (seen != expected) {
        fail(at + "multiplier operands " + std::to_string(product.a) + " x " +
             std::to_string(product.b) + " in cycle " + std::to_string(product.cycle) +
             ": expected " + std::to_string(expected) + ", seen " + std::to_string(seen));
      }
      ++products_checked_;
    }
    products_.pop_front();
  }
}

void Bench::check_done() {
  const std::string at = "cycle " + std::to_string(cycle_) + ": ";
  if (done_seen_ && done_forbidden_) {
    fail(at + "done high, expected low (accumulation in progress, after a start, a reset or "
              "TRACK left; last window pulse " +
         (last_window_start_ == kNever ? std::string("none") : std::to_string(last_window_start_)) +
         ")");
  }
  if (!done_seen_ && cycle_ >= done_required_from_) {
    fail(at + "done low, expected high from cycle " + std::to_string(done_required_from_) +
         " after the last window's pulse in cycle " + std::to_string(last_window_start_));
  }
}

void Bench::check_window_count() {
  if (cycle_ < count_checked_from_) {
    count_seen_valid_ = false;
    return;
  }
  // Window starts are in cycle order
  const auto begin = window_starts_.begin();
  const auto end = window_starts_.end();
  const auto written =
      cycle_ >= kWrittenBy ? std::upper_bound(begin, end, cycle_ - kWrittenBy) : begin;
  const uint32_t lower = static_cast<uint32_t>(written - begin);
  const uint32_t upper = static_cast<uint32_t>(std::lower_bound(begin, end, cycle_) - begin);
  if (window_count_seen_ < lower || window_count_seen_ > upper) {
    fail("cycle " + std::to_string(cycle_) + ": window_count " +
         std::to_string(window_count_seen_) + ", expected " + std::to_string(lower) +
         (upper == lower ? "" : " to " + std::to_string(upper)) + " with " +
         std::to_string(window_starts_.size()) + " windows sent in this accumulation");
  }
  if (count_seen_valid_ && window_count_seen_ < count_previous_) {
    fail("cycle " + std::to_string(cycle_) + ": window_count fell from " +
         std::to_string(count_previous_) + " to " + std::to_string(window_count_seen_) +
         " within an accumulation");
  }
  count_seen_valid_ = true;
  count_previous_ = window_count_seen_;
}

void Bench::record_events() {
  const uint64_t now = cycle_;
  if (reset_now_) {
    clear_stamps(now, now + 1);
    reference_ = Sums{};
    window_starts_.clear();
    last_window_start_ = kNever;
    sums_known_ = true;
    done_forbidden_ = true;
    done_required_from_ = kNever;
    count_checked_from_ = now + 1;
    count_seen_valid_ = false;
    port_busy_until_ = 0;
    loop_reads_.clear();
    products_.clear();
    track_previous_ = false;
    return;
  }

  // Accumulation start, soft reset and leaving TRACK
  if (acc_start_ || soft_reset_) {
    for (unsigned lane = 0; lane < kLanes; ++lane) push_stamp(lane, LaneStat{}, now, now + 1);
    reference_ = Sums{};
    window_starts_.clear();
    last_window_start_ = kNever;
    sums_known_ = true;
    count_checked_from_ = now + 2;
    count_seen_valid_ = false;
  }
  if (acc_start_ || soft_reset_ || !track_) {
    done_forbidden_ = true;
    done_required_from_ = kNever;
  }
  if (!track_ && track_previous_ && !soft_reset_) {
    // An accumulation left before its end is discarded, and neither its
    // sums nor WINDOW_COUNT are specified until the next start or soft reset
    const bool in_progress =
        !window_starts_.empty() &&
        (last_window_start_ == kNever || now < last_window_start_ + kWrittenBy);
    if (in_progress) sums_known_ = false;
    count_checked_from_ = kNever;
  }

  track_previous_ = track_;

  // Window pulse
  if (window_start_) {
    Samples v = held_;
    v[kLanes] = sample16_next_;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      const LaneStat add = products(v, static_cast<int>(lane));
      if (window_first_) {
        reference_[lane] = add;
      } else {
        reference_[lane].power += add.power;
        reference_[lane].pair += add.pair;
      }
      push_stamp(lane, reference_[lane], now + 1, now + kWrittenBy);
    }
    window_starts_.push_back(now);
    port_busy_until_ = now + kWrittenBy;
    if (window_last_) {
      last_window_start_ = now;
      done_forbidden_ = false;
      done_required_from_ = now + kWrittenBy;
    }
  }

  // Loop write
  if (loop_active_ && loop_now_.op == LoopOp::kWrite) {
    push_stamp(loop_now_.lane, loop_now_.data, now + 1, now + 1);
  }
}

void Bench::push_stamp(unsigned lane, const LaneStat& value, uint64_t earliest, uint64_t certain) {
  stamps_[lane].push_back(Stamp{value, earliest, certain});
}

void Bench::clear_stamps(uint64_t earliest, uint64_t certain) {
  for (auto& lane : stamps_) {
    lane.clear();
    lane.push_back(Stamp{LaneStat{}, earliest, certain});
  }
}

// Drops values that a later value has certainly replaced
void Bench::prune_stamps() {
  for (auto& lane : stamps_) {
    size_t keep = 0;
    uint64_t later_certain = kNever;
    for (size_t j = lane.size(); j-- > 1;) {
      later_certain = std::min(later_certain, lane[j].certain);
      if (later_certain <= cycle_) {
        keep = j;
        break;
      }
    }
    if (keep > 0) lane.erase(lane.begin(), lane.begin() + static_cast<long>(keep));
  }
}

}  // namespace stats
