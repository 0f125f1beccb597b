// Unit bench of the statistics engine: drivers, reference sums and checks
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench_common.h"

class Vtic_stats_unit;
class VerilatedContext;

namespace stats {

constexpr int kLanes = 16;
constexpr int kSamples = kLanes + 1;
constexpr int kTapBits = 13;
constexpr int kTapLimit = 4095;
constexpr int kPowerBits = 40;
constexpr int kPairBits = 41;
constexpr int kLaneSumBits = 31;
constexpr int kLaneLowBits = 16;
constexpr int kLaneCarryBits = 2;
constexpr int kCountBits = 19;
constexpr int kClipBits = 17;
constexpr int kConcBlockBits = 11;
constexpr int kConcSumBits = 23;
constexpr int kConcSquareBits = 36;
constexpr int kMulBits = 14;
constexpr int kProductBits = 2 * kMulBits;
constexpr int kMinSpacing = 32;

// The latest cycle, counted from the window's start pulse, by which a
// window's sums must be readable (n+48 with the pulse in n+8)
constexpr uint64_t kWrittenBy = 40;

// Statistics window word indices
constexpr unsigned kIndexLaneSum = 64;
constexpr unsigned kIndexCount = 80;
constexpr unsigned kIndexClip = 81;
constexpr unsigned kIndexConcBlocks = 82;
constexpr unsigned kIndexConcSum = 83;
constexpr unsigned kIndexConcSquareLow = 84;
constexpr unsigned kIndexConcSquareHigh = 85;
constexpr unsigned kIndexLast = kIndexConcSquareHigh;

constexpr uint64_t kNever = UINT64_MAX;

using testbench::Options;
using testbench::TestFailure;
using testbench::fail;
using testbench::hex;
using testbench::mask;
using testbench::sign_extend;

// One lane RAM word: P unsigned, R held sign-extended
struct LaneStat {
  uint64_t power = 0;
  int64_t pair = 0;

  bool operator==(const LaneStat& other) const {
    return power == other.power && pair == other.pair;
  }
  bool operator!=(const LaneStat& other) const { return !(*this == other); }

  // Host view, word 0..3 of the lane (P low, P high, R low, R high)
  uint32_t word(unsigned part) const;
  std::string text() const;
};

using Sums = std::array<LaneStat, kLanes>;
using Samples = std::array<int, kSamples>;

// A value a lane may show, and the cycles from which it may and must show
struct Stamp {
  LaneStat value;
  uint64_t earliest = 0;
  uint64_t certain = 0;
};

// Flop registers fed by the lane sums and the concentration detector
struct FlopRegs {
  std::array<int64_t, kLanes> lane_sum{};
  // Carry of each lane not yet folded into its high part, -1, 0 or +1. The
  // lane_sum port carries M minus carry * 2^16.
  std::array<int, kLanes> lane_carry{};
  uint64_t count = 0;
  uint64_t clip = 0;
  uint64_t conc_blocks = 0;
  int64_t conc_sum = 0;
  uint64_t conc_square = 0;

  uint32_t word(unsigned index) const;
};

struct HostRead {
  unsigned index = 0;
  uint64_t request = 0;
  uint64_t ack = 0;
  uint32_t value = 0;
};

enum class LoopOp { kRead, kWrite, kMultiply };

struct LoopRequest {
  LoopOp op = LoopOp::kRead;
  unsigned lane = 0;
  LaneStat data;
  int64_t a = 0;
  int64_t b = 0;
};

class Bench {
 public:
  explicit Bench(const Options& options);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  const Options& options;
  std::mt19937_64 rng;

  // Cycle loop
  void step();
  void step(uint64_t count);
  uint64_t cycle() const { return cycle_; }
  void finish();

  // Random helpers
  uint64_t uniform(uint64_t low, uint64_t high);
  int64_t uniform_signed(int64_t low, int64_t high);
  bool chance(double probability);
  int random_sample(int level);
  Samples random_window(int level);

  // Sequencer, each acting in the next cycle stepped
  void reset(uint64_t cycles);
  void start_accumulation();
  void soft_reset(bool track_after);
  void leave_track();

  // Capture: a window whose start pulse falls in the next cycle stepped
  void send_window(const Samples& samples, bool first, bool last);
  unsigned windows_sent() const { return static_cast<unsigned>(window_starts_.size()); }

  // Runs one accumulation: start, a gap, then the windows at the spacing
  // drawn by spacing(), and returns with the last window's pulse stepped
  template <typename Spacing, typename Source>
  void run_accumulation(unsigned windows, Spacing spacing, Source source);

  // Waits for done after the last window, then reads every lane through the
  // loop port and the host port and compares with the reference sums
  void check_final_sums(const std::string& label);

  // Host reads through stat_rd
  void host_read(unsigned index);
  bool host_idle() const { return host_queue_.empty() && !host_busy_; }
  void wait_host_idle(uint64_t limit);
  void set_random_reads(double rate, bool lanes_only);
  const std::vector<HostRead>& host_log() const { return host_log_; }
  uint64_t host_reads_checked() const { return host_reads_checked_; }
  uint64_t reads_in_flight() const { return reads_in_flight_; }
  uint64_t reads_older_state() const { return reads_older_state_; }

  // Flop register inputs
  void set_flop_regs(const FlopRegs& regs);
  FlopRegs random_flop_regs();
  void set_random_flop_changes(double rate);

  // Loop engine, only while done
  void loop_request(const LoopRequest& request);
  bool loop_idle() const { return loop_queue_.empty(); }
  void wait_loop_idle(uint64_t limit);
  void wait_done(uint64_t limit);
  uint64_t loop_reads_checked() const { return loop_reads_checked_; }
  uint64_t products_checked() const { return products_checked_; }

 private:
  struct PendingProduct {
    uint64_t cycle;
    int64_t a;
    int64_t b;
  };
  struct PendingRead {
    uint64_t cycle;
    unsigned lane;
    LaneStat expected;
  };

  void drive_window();
  void drive_host();
  void drive_loop();
  void drive_flops();
  void apply();
  void apply_loop();
  void sample_outputs();
  void check_cycle();
  void check_host_ack();
  void check_loop();
  void check_done();
  void check_window_count();
  void record_events();
  void check_host_value(const HostRead& read);
  void push_stamp(unsigned lane, const LaneStat& value, uint64_t earliest, uint64_t certain);
  void clear_stamps(uint64_t earliest, uint64_t certain);
  void prune_stamps();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtic_stats_unit> top_;
  bool finished_ = false;
  uint64_t cycle_ = 0;
  uint64_t limit_ = 0;

  // Sequencer inputs of the cycle being stepped
  bool reset_now_ = false;
  uint64_t reset_left_ = 0;
  bool track_ = false;
  bool track_next_ = false;
  bool track_previous_ = false;
  bool acc_start_ = false;
  bool soft_reset_ = false;

  // Capture inputs
  bool window_pending_ = false;
  Samples window_next_{};
  bool first_next_ = false;
  bool last_next_ = false;
  bool window_start_ = false;
  bool window_first_ = false;
  bool window_last_ = false;
  Samples held_{};
  bool sample16_pending_ = false;
  int sample16_next_ = 0;
  int sample16_out_ = 0;

  // Reference of the accumulation in progress
  Sums reference_{};
  std::vector<uint64_t> window_starts_;
  uint64_t last_window_start_ = kNever;
  std::array<std::vector<Stamp>, kLanes> stamps_;
  bool sums_known_ = true;
  uint64_t port_busy_until_ = 0;

  // done and WINDOW_COUNT expectations
  bool done_forbidden_ = true;
  uint64_t done_required_from_ = kNever;
  uint64_t count_checked_from_ = kNever;
  bool count_seen_valid_ = false;
  uint32_t count_previous_ = 0;
  bool done_seen_ = false;
  uint32_t window_count_seen_ = 0;

  // Host agent
  std::deque<unsigned> host_queue_;
  bool host_busy_ = false;
  unsigned host_index_ = 0;
  uint64_t host_request_ = 0;
  uint64_t host_gap_ = 0;
  uint64_t host_quiet_ = 0;
  double random_read_rate_ = 0.0;
  bool random_lanes_only_ = false;
  std::vector<HostRead> host_log_;
  uint64_t host_reads_checked_ = 0;
  uint64_t reads_in_flight_ = 0;
  uint64_t reads_older_state_ = 0;
  bool ack_seen_ = false;
  uint32_t rdata_seen_ = 0;

  // Flop registers and their history
  FlopRegs flops_;
  std::deque<std::pair<uint64_t, FlopRegs>> flop_history_;
  double flop_change_rate_ = 0.0;

  // Loop agent
  std::deque<LoopRequest> loop_queue_;
  bool loop_active_ = false;
  LoopRequest loop_now_;
  bool mul_now_ = false;
  std::deque<PendingProduct> products_;
  std::deque<PendingRead> loop_reads_;
  uint64_t loop_reads_checked_ = 0;
  uint64_t products_checked_ = 0;
  bool gnt_seen_ = false;
};

template <typename Spacing, typename Source>
void Bench::run_accumulation(unsigned windows, Spacing spacing, Source source) {
  start_accumulation();
  step();

  // The first candidate is word r+2, so its pulse is no earlier than r+10
  step(9 + uniform(0, 8));
  for (unsigned k = 0; k < windows; ++k) {
    send_window(source(k), k == 0, k + 1 == windows);
    step();
    if (k + 1 < windows) {
      const unsigned gap = spacing(k);
      if (gap < kMinSpacing) fail("testbench drew a window spacing below the minimum");
      step(gap - 1);
    }
  }
}

using TestFunction = void (*)(Bench&);

struct TestEntry {
  const char* name;
  TestFunction run;
};

const std::vector<TestEntry>& test_table();

}  // namespace stats
