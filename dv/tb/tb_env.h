// Lock-step cycle loop of the RTL and the reference model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench_common.h"
#include "tb_ref.h"
#include "tic_model.h"

class Vtic_top;
class VerilatedContext;

namespace tb {

using testbench::Options;
using testbench::TestFailure;
using testbench::fail;

std::string hex(uint32_t value);

struct Cycle {
  uint64_t number = 0;
  tic::PortIn in;
  tic::PortOut seen;
  tic::PortOut expected;
  bool compared = false;
  bool snapshot_in_flight = false;  // the model's snapshot state in this cycle
  int snapshot_age = 0;
};

// Read data that the specification bounds instead of fixing
struct ApbRelax {
  bool prdata = false;
  uint32_t prdata_mask = 0xFFFFFFFFu;
};

class Env {
 public:
  explicit Env(const Options& options);
  ~Env();
  Env(const Env&) = delete;
  Env& operator=(const Env&) = delete;

  const Options& options;
  std::mt19937_64 rng;
  tic::PortIn in;
  tic::Model model;

  // Cycle loop
  void step();
  void step(uint64_t count);
  uint64_t cycle() const { return cycle_; }
  const Cycle& last() const { return history_.back(); }
  const Cycle& past(unsigned age) const;
  size_t depth() const { return history_.size(); }
  bool comparing() const { return comparing_; }
  void set_limit(uint64_t cycles) { limit_ = cycles; }

  // Runs the final blocks of the RTL, whose checks count too
  void finish();

  // Reset
  bool reset_at(uint64_t cycle) const;
  void schedule_reset(uint64_t first, uint64_t count);
  void reset(uint64_t count);

  // Background drivers run before each cycle, monitors after it
  using Hook = std::function<void(Env&)>;
  int add_driver(Hook hook);
  int add_monitor(Hook hook);
  void remove(int id);

  // SNAPSHOT completion, whose walk the specification bounds rather than fixes
  uint64_t snapshot_done() const { return snapshot_done_; }

  // Random helpers
  uint64_t uniform(uint64_t low, uint64_t high);
  int64_t uniform_signed(int64_t low, int64_t high);
  bool chance(double probability);

  uint64_t compared_cycles() const { return compared_cycles_; }

  // While a sink is set, PRDATA mismatches are listed there instead of
  // failing at once, so one readback can report every wrong register
  void collect_reads(std::vector<std::string>* sink) { read_sink_ = sink; }
  uint64_t checked_stat_reads() const { return checked_stat_reads_; }
  uint64_t unchecked_stat_reads() const { return unchecked_stat_reads_; }
  uint64_t loop_bounded_reads() const { return loop_bounded_reads_; }

 private:
  struct Entry {
    int id;
    Hook hook;
  };

  void drive();
  void sample(tic::PortOut& seen) const;
  void compare(const Cycle& cycle);
  ApbRelax relax(const Cycle& cycle);
  const Cycle* read_taken() const;
  void follow_walk(Cycle& cycle);
  void follow_stat_port(Cycle& cycle);
  void follow_loop_commit(Cycle& cycle);
  void narrow_walk(const Cycle& cycle, int earliest, int latest, const std::string& what);
  void check_walk_results(const Cycle& cycle);
  void track_snapshot(const Cycle& cycle);
  void trace(const Cycle& cycle) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtic_top> top_;
  void* commit_probe_ = nullptr;
  std::deque<Cycle> history_;
  std::vector<Entry> drivers_;
  std::vector<Entry> monitors_;
  std::vector<std::pair<uint64_t, uint64_t>> resets_;
  int next_id_ = 1;
  uint64_t cycle_ = 0;
  uint64_t limit_ = 10'000'000;
  uint64_t low_run_ = 0;
  uint64_t compared_cycles_ = 0;
  uint64_t snapshot_done_ = 0;
  std::vector<std::string>* read_sink_ = nullptr;
  uint64_t checked_stat_reads_ = 0;
  uint64_t unchecked_stat_reads_ = 0;
  uint64_t loop_bounded_reads_ = 0;

  // Start of the design's snapshot walk, counted from the SNAPSHOT cycle and
  // narrowed by every bounded cycle the design shows
  struct Walk {
    uint64_t command = 0;
    int first = 0;
    int last = 0;
    bool valid_seen = false;
    uint32_t crc = 0;
  };
  Walk walk_;
  bool comparing_ = false;
  bool finished_ = false;
  uint64_t trace_from_ = UINT64_MAX;
  uint64_t trace_to_ = 0;
};

}  // namespace tb
