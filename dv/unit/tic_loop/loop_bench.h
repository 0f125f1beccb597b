// Unit bench of the loop engine: the units around it, the expected engine and the checks
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench_common.h"
#include "tic_arith.h"
#include "tic_loop_model.h"

class Vtic_loop_unit;
class VerilatedContext;

namespace loopunit {

using tic::CoefSet;
using tic::Gear;
using tic::LoopConfig;
using tic::Monitor;
using tic::StatSums;
using tic::UpdateResult;
using tic::kLanes;
using tic::kLoops;

constexpr int kCoefKinds = tic::kCoefKinds;
constexpr uint64_t kNever = UINT64_MAX;

// The statistics engine raises done in cycle n_last + 42: the last window
// reaches it in n_last + 8 and its last pair product is written back at the
// end of n_last + 41. The engine takes its update timing from that edge.
constexpr uint64_t kDoneDelay = 42;

// Statistics that are exact from n_last + 8 (lane sums and count) and by
// n_last + 40 (concentration sums)
constexpr uint64_t kLaneSumsDelay = 8;
constexpr uint64_t kConcDelay = 40;

// The snapshot walk takes the bank's read port for 48 cycles after the lock
constexpr uint64_t kWalkCycles = 48;

// LOG_WINDOWS range
constexpr uint32_t kLogWindowsMin = 12;
constexpr uint32_t kLogWindowsMax = 16;

// Physical limits of the statistics
constexpr int64_t kTapLimit = 4095;
constexpr uint32_t kCountMax = 1u << 18;
constexpr uint32_t kBlocksMax = 1024;

// Port widths
constexpr int kPowerBits = 40;
constexpr int kPairBits = 41;
constexpr int kLaneSumBits = 31;
constexpr int kCountBits = 19;
constexpr int kClipBits = 17;
constexpr int kBlockBits = 11;
constexpr int kBlockSumBits = 23;
constexpr int kBlockSquareBits = 36;
constexpr int kMulBits = 14;
constexpr int kCoefBusBits = 13;
constexpr int kHealthBits = 32;
constexpr int kGearBits = 5;

using testbench::Options;
using testbench::TestFailure;
using testbench::fail;
using testbench::hex;
using testbench::mask;
using testbench::sign_extend;

// Configuration as driven, the engine's fields and the rest
struct Config {
  LoopConfig loop;
  uint32_t log_windows = 12;
  uint32_t qual_level = 1920;
  uint32_t agc_holdoff = 256;
  uint32_t rx_holdoff = 256;
};

// One update as the test wants it, cycles counted from n_last
struct Plan {
  std::string kind;
  StatSums sums;
  LoopConfig config;
  bool new_active = false;
  CoefSet active;

  uint64_t gap = 16;              // accumulation start to n_last
  bool config_changes = false;    // random changes of the update's fields after its start
  bool log_windows_change = false;  // another LOG_WINDOWS while accumulating
  uint64_t soft_reset = kNever;   // soft reset in cycle n_last + this
  uint64_t lock_from = kNever;    // snapshot lock from n_last + this
  uint64_t lock_cycles = 0;
  uint64_t leave_track = kNever;  // MODE_REQ leaves TRACK in n_last + this
};

// How an update ended
struct Outcome {
  bool committed = false;
  bool discarded = false;
  uint64_t n_last = 0;
  uint64_t commit = kNever;
  UpdateResult result;
};

// Counts of what the tests reached
struct Tally {
  uint64_t updates = 0;
  uint64_t commits = 0;
  uint64_t discarded = 0;
  std::array<std::array<uint64_t, 10>, kLoops> reasons{};
  uint64_t shadow_writes = 0;
  uint64_t ram_reads = 0;
  uint64_t ram_writes = 0;
  uint64_t products = 0;
  uint64_t bank_reads = 0;
  uint64_t bank_refused = 0;
  uint64_t lock_waits = 0;
  uint64_t commit_soft_resets = 0;
  uint64_t soft_resets = 0;
  uint64_t converged_events = 0;
  uint64_t diverged_events = 0;
  uint64_t starved_events = 0;
  uint64_t clamped = 0;
  uint64_t restores = 0;
  uint64_t track_exits = 0;
  uint64_t updates_saturated = 0;
  uint64_t last_step_saturated = 0;
  uint64_t conv_count_255 = 0;
  uint64_t div_count_255 = 0;
  uint64_t big_shift = 0;
  uint64_t gear_zero = 0;
  uint64_t leak = 0;
};

class Bench {
 public:
  explicit Bench(const Options& options);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  const Options& options;
  std::mt19937_64 rng;
  Tally tally;

  // Cycle loop
  void step();
  void step(uint64_t count);
  uint64_t cycle() const { return cycle_; }
  void finish();

  // Random helpers
  uint64_t uniform(uint64_t low, uint64_t high);
  int64_t uniform_signed(int64_t low, int64_t high);
  double real(double low, double high);
  double normal();
  bool chance(double probability);

  // Reset, mode requests and the sequencer's other pulses
  void reset(uint64_t cycles);
  void request_track(bool track);
  bool track() const { return track_; }
  bool accumulating() const { return acc_open_ && acc_last_ == kNever; }
  void soft_reset_at(uint64_t cycle) { soft_resets_[cycle] = true; }
  void restore_at(uint64_t cycle) { restores_[cycle] = true; }
  void lock(uint64_t from, uint64_t cycles);
  void at(uint64_t cycle, std::function<void()> action);

  // Configuration
  Config& config() { return config_; }
  void set_next_log_windows(uint32_t value) { next_log_windows_ = value; }
  uint32_t accumulation_log_windows() const { return acc_log_windows_; }
  const CoefSet& active() const { return active_; }

  // Runs one update from the accumulation in progress until it has
  // committed and its commit window has closed, or was discarded
  Outcome run_update(const Plan& plan);

  // State of the expected engine, for tests
  const std::array<Gear, kLoops>& gears() const { return expect_.gears; }
  uint32_t updates(int loop) const { return expect_.health[loop].updates; }
  const Monitor& converged(int loop) const { return expect_.health[loop].converged; }
  const Monitor& diverged(int loop) const { return expect_.health[loop].diverged; }
  uint32_t update_count() const { return expect_.update_count; }
  bool busy() const { return expect_.phase != Phase::kIdle; }

 private:
  enum class Phase { kIdle, kStarting, kComputed, kCommitting };

  struct Health {
    bool learned = false;
    uint32_t reason = 0;
    bool clamped = false;
    uint32_t updates = 0;
    uint32_t last_step = 0;
    Monitor converged;
    Monitor diverged;
  };

  // The engine as the model's functions define it, stepped per edge
  struct Expect {
    Phase phase = Phase::kIdle;
    std::array<Health, kLoops> health{};
    std::array<Gear, kLoops> gears{};
    uint16_t lfsr = tic::kDitherSeed;
    uint16_t lfsr_start = tic::kDitherSeed;
    uint32_t update_count = 0;
    uint64_t starve = 0;
    UpdateResult result;
    LoopConfig config;
    uint64_t n_last = kNever;
    uint64_t start = kNever;
    uint64_t shadow_until = 0;
    uint64_t wait_from = kNever;
    uint64_t commit = kNever;
    uint64_t commit_end = 0;
  };

  // What the expected engine sees at one edge
  struct EdgeInputs {
    bool track = false;
    bool track_next = false;
    bool soft_reset = false;
    bool started = false;
    bool restore = false;
    bool commit = false;
  };

  // Event bits of one edge
  static constexpr uint32_t kEventDone = 1u << 0;
  static constexpr uint32_t kEventConvergedLsb = 1;
  static constexpr uint32_t kEventDivergedLsb = 4;
  static constexpr uint32_t kEventStarved = 1u << 7;
  static constexpr uint32_t kEventConvergedMask = 7u << kEventConvergedLsb;
  static constexpr uint32_t kEventDivergedMask = 7u << kEventDivergedLsb;

  void drive_config();
  void drive_statistics(bool final);
  void randomize_statistics();
  void apply_inputs();
  void check_state();
  void check_events(uint32_t expected);
  void record_accesses();
  uint32_t expect_clock(const EdgeInputs& inputs);
  void expect_commit();
  uint32_t health_word(int loop) const;
  uint32_t gear_word() const;
  int32_t bank_read(bool active, unsigned kind, unsigned lane) const;
  bool locked(uint64_t cycle) const;
  bool walking(uint64_t cycle) const;
  bool bank_busy(uint64_t cycle) const;
  void check_shadow();
  std::string where() const;
  std::string case_text() const;
  [[noreturn]] void mismatch(const std::string& what, const std::string& expected,
                             const std::string& seen) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtic_loop_unit> top_;
  bool finished_ = false;
  uint64_t cycle_ = 0;
  uint64_t limit_ = 0;
  uint64_t trace_from_ = kNever;
  uint64_t trace_to_ = 0;

  // Sequencer
  bool in_reset_ = false;
  uint64_t reset_left_ = 0;
  bool track_ = false;
  bool mode_req_track_ = false;
  bool granted_before_ = false;
  uint64_t commit_taken_ = kNever;
  std::map<uint64_t, bool> soft_resets_;
  std::map<uint64_t, bool> restores_;
  std::vector<std::pair<uint64_t, uint64_t>> locks_;
  std::multimap<uint64_t, std::function<void()>> actions_;

  // Configuration
  Config config_;
  uint32_t next_log_windows_ = 12;

  // Accumulation and statistics
  bool acc_open_ = false;
  uint64_t acc_start_ = 0;
  uint64_t acc_last_ = kNever;
  uint32_t acc_log_windows_ = 12;
  bool done_flag_ = false;
  StatSums sums_;
  std::array<uint64_t, kLanes> ram_power_{};
  std::array<int64_t, kLanes> ram_pair_{};
  bool ram_read_before_ = false;
  uint64_t ram_data_power_ = 0;
  int64_t ram_data_pair_ = 0;
  struct Product {
    bool valid = false;
    int64_t value = 0;
  };
  std::array<Product, 3> products_{};

  // Bank
  CoefSet active_;
  CoefSet shadow_;
  std::array<std::array<bool, kLanes>, kCoefKinds> written_{};
  uint64_t window_from_ = kNever;  // commit window of the last commit, a+1
  bool shadow_checked_ = false;

  // Expected engine and the update being run
  Expect expect_;
  const Plan* plan_ = nullptr;
  uint64_t update_index_ = 0;
  uint64_t update_n_last_ = kNever;
  bool in_update_ = false;

  // Outputs of the cycle being stepped
  bool commit_take_ = false;
  bool soft_now_ = false;
  bool restore_now_ = false;
  bool acc_start_now_ = false;
  bool track_next_ = false;
};

using TestFunction = void (*)(Bench&);

struct TestEntry {
  const char* name;
  TestFunction run;
};

const std::vector<TestEntry>& test_table();
void print_report(Bench& bench, double seconds);

}  // namespace loopunit
