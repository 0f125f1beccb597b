#include "tb_check.h"

#include <algorithm>
#include <string>

namespace tb {

namespace {

constexpr size_t kWords = 32;

bool reset_within(const Env& env, unsigned newest_age, unsigned oldest_age) {
  for (unsigned age = newest_age; age <= oldest_age; ++age) {
    if (!env.past(age).in.rst_n) return true;
  }
  return false;
}

}  // namespace

RefPath::RefPath(Env& env, const tic::CoefSet& set) : env_(env), start_(env.cycle()) {
  schedule_.emplace_back(start_, set);
  id_ = env_.add_monitor([this](Env&) { on_cycle(); });
}

RefPath::~RefPath() { env_.remove(id_); }

void RefPath::apply_from(uint64_t input_cycle, const tic::CoefSet& set) {
  if (input_cycle < env_.cycle()) {
    fail("testbench changed the reference set for a word already presented");
  }
  while (!schedule_.empty() && schedule_.back().first >= input_cycle) schedule_.pop_back();
  schedule_.emplace_back(input_cycle, set);
}

const tic::CoefSet& RefPath::set_for(uint64_t cycle) const {
  const tic::CoefSet* chosen = &schedule_.front().second;
  for (const auto& entry : schedule_) {
    if (entry.first <= cycle) chosen = &entry.second;
  }
  return *chosen;
}

const RefPath::Entry* RefPath::find(uint64_t cycle) const {
  for (const Entry& entry : words_) {
    if (entry.cycle == cycle) return &entry;
  }
  return nullptr;
}

bool RefPath::predicted(uint64_t input_cycle, Word* y, bool* valid) const {
  const Entry* previous = find(input_cycle - 1);
  const Entry* current = find(input_cycle);
  const Entry* next = find(input_cycle + 1);
  if (!previous || !current || !next) return false;
  *valid = current->valid;
  *y =
      current->valid ? correct(previous->stage, current->stage, next->stage, current->set) : Word{};
  return true;
}

void RefPath::on_cycle() {
  const Cycle& now = env_.last();

  // A reset empties the bank, so later words use zero coefficients until told otherwise
  Entry entry;
  entry.cycle = now.number;
  entry.reset = !now.in.rst_n;
  entry.valid = now.in.adc_valid && now.in.rst_n;
  if (entry.reset) {
    schedule_.clear();
    schedule_.emplace_back(now.number, tic::CoefSet{});
  }
  entry.set = set_for(now.number);
  entry.stage = gain_offset(now.in.adc, entry.valid, entry.set);
  words_.push_back(entry);
  if (words_.size() > kWords) words_.pop_front();
  while (schedule_.size() > 1 && schedule_[1].first <= now.number) {
    schedule_.erase(schedule_.begin());
  }

  if (!now.compared || now.number < start_ + kLatency + 1) return;

  Word y{};
  bool valid = false;
  if (reset_within(env_, 1, kLatency)) {
    // Flushed by the reset
  } else if (!predicted(now.number - kLatency, &y, &valid)) {
    fail("reference path lost its input history");
  }

  if (now.seen.out_valid != valid) {
    fail("cycle " + std::to_string(now.number) + ": out_valid independent calculation " +
         std::to_string(valid) + " seen " + std::to_string(now.seen.out_valid));
  }
  for (int k = 0; k < tic::kLanes; ++k) {
    if (now.seen.out[k] != y[k]) {
      fail("cycle " + std::to_string(now.number) + ": out_data lane " + std::to_string(k) +
           " independent calculation " + std::to_string(y[k]) + " seen " +
           std::to_string(now.seen.out[k]));
    }
    if (valid && (y[k] == kOutMin || y[k] == kOutMax)) ++saturated_;
  }
  ++checked_;
}

BypassCheck::BypassCheck(Env& env) : env_(env) {
  id_ = env_.add_monitor([this](Env&) {
    const Cycle& now = env_.last();
    if (!covers(now.number) || env_.depth() <= kLatency) return;
    const Cycle& then = env_.past(kLatency);
    if (reset_within(env_, 0, kLatency)) return;
    const bool valid = then.in.adc_valid;
    bool good = now.seen.out_valid == valid;
    for (int k = 0; k < tic::kLanes && good; ++k) {
      good = now.seen.out[k] == (valid ? 4 * then.in.adc[k] : 0);
    }
    if (!good) {
      fail("cycle " + std::to_string(now.number) +
           ": bypass output is not 4x the input word of cycle " + std::to_string(then.number));
    }
    ++checked_;
  });
}

BypassCheck::~BypassCheck() { env_.remove(id_); }

void BypassCheck::open(uint64_t first) {
  if (!windows_.empty() && windows_.back().second == UINT64_MAX) return;
  windows_.emplace_back(first, UINT64_MAX);
}

void BypassCheck::close(uint64_t last) {
  if (!windows_.empty() && windows_.back().second == UINT64_MAX) windows_.back().second = last;
}

bool BypassCheck::covers(uint64_t cycle) const {
  for (const auto& window : windows_) {
    if (cycle >= window.first && cycle <= window.second) return true;
  }
  return false;
}

}  // namespace tb
