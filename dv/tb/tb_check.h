// Checks of the corrected output computed without the reference model
#pragma once

#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_ref.h"

namespace tb {

// Recomputes every output word from the input words and the coefficient set
// the test knows each word is corrected with.
class RefPath {
 public:
  RefPath(Env& env, const tic::CoefSet& set);
  ~RefPath();

  // Words presented from input_cycle on are corrected with set
  void apply_from(uint64_t input_cycle, const tic::CoefSet& set);

  // Output of the word presented in input_cycle, once its neighbours are known
  bool predicted(uint64_t input_cycle, Word* y, bool* valid) const;

  uint64_t checked() const { return checked_; }
  uint64_t saturated() const { return saturated_; }

 private:
  struct Entry {
    uint64_t cycle = 0;
    bool valid = false;
    bool reset = false;
    tic::CoefSet set;
    LaneStage stage;
  };

  void on_cycle();
  const tic::CoefSet& set_for(uint64_t cycle) const;
  const Entry* find(uint64_t cycle) const;

  Env& env_;
  int id_;
  uint64_t start_;
  std::deque<Entry> words_;
  std::vector<std::pair<uint64_t, tic::CoefSet>> schedule_;
  uint64_t checked_ = 0;
  uint64_t saturated_ = 0;
};

// Bypass: every output word is 4x the input word of six cycles earlier
class BypassCheck {
 public:
  explicit BypassCheck(Env& env);
  ~BypassCheck();

  // Output cycles from first on, until close() names the last one
  void open(uint64_t first);
  void close(uint64_t last);
  uint64_t checked() const { return checked_; }

 private:
  bool covers(uint64_t cycle) const;

  Env& env_;
  int id_;
  std::vector<std::pair<uint64_t, uint64_t>> windows_;
  uint64_t checked_ = 0;
};

}  // namespace tb
