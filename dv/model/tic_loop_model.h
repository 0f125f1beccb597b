// Loop engine: update tests, loops, gear schedule and health, stepped per update
#ifndef TIC_LOOP_MODEL_H
#define TIC_LOOP_MODEL_H

#include <array>
#include <cstdint>
#include <limits>

#include "../../sw/tic_regs.h"
#include "tic_bank.h"
#include "tic_model.h"
#include "tic_stats_model.h"

namespace tic {

constexpr int kLoops = 3;

// Update timing, counted from the word of the last window
constexpr uint64_t kUpdateStartDelay = 48;
constexpr uint64_t kCommitWindowCycles = 4;

// Cycles of the update, counted from its start, in which it reads its
// configuration fields
constexpr uint64_t kReadTests = 256;
constexpr uint64_t kReadStep[] = {1024, 2560, 4096};
constexpr uint64_t kReadMonitors = 7936;

// Datapath words and the mantissas of the statistics
constexpr int kWordBits = 20;
constexpr int kMantissaBits = 15;
constexpr int kOperandBits = 14;

// Constants of the update tests
constexpr int64_t kOffsetTestLimit = 20;  // 40 LSB in offset LSB, against a C mantissa of 2^7
constexpr int kCountMantissaLead = 7;

// The skew loop keeps every lane within 1 ps of the lane mean (2^-18 Ts)
constexpr int32_t kSkewLimit = 1510;
constexpr uint32_t kConcBlocksNeeded = 1024;
constexpr int kConcLogBlocks = 10;
constexpr int kConcMantissaBits = 18;
// X of the concentration test takes three bits more than the mantissas
constexpr int kConcExtraBits = 3;

// The skew prefix sums take two words and four guard bits
constexpr int kSkewGuardBits = 4;
constexpr int kChainBits = 2 * kWordBits;

// Steps
constexpr uint16_t kDitherSeed = 0xACE1u;
constexpr int kDitherBits = 16;
constexpr uint32_t kLastStepMax = 65535;
constexpr uint32_t kUpdatesMax = 255;

// Monitors and starvation
constexpr uint32_t kMonitorRunMax = 255;
constexpr uint64_t kStarveUnit = 1024;

// Reasons of the health registers
enum Reason : uint32_t {
  kReasonLearned = 0,
  kReasonDisabled = 1,
  kReasonMode = 2,
  kReasonLowPower = 3,
  kReasonClipping = 4,
  kReasonOffsetTone = 5,
  kReasonSpread = 6,
  kReasonNyquist = 7,
  kReasonNearDc = 8,
  kReasonSnapshotLock = 9,
};

using Wide = __int128;
using LaneErrors = std::array<Wide, kLanes>;
using LaneValues = std::array<int32_t, kLanes>;

// Fields of the configuration registers that an update takes
struct LoopConfig {
  struct Step {
    uint32_t shift_start = 1;
    uint32_t shift_final = 6;
    uint32_t gear_updates = 4;
    uint32_t leak_shift = 0;
    uint32_t step_max = 1024;
  };
  uint32_t loop_enable = 7;
  std::array<Step, kLoops> step{};
  uint32_t power_floor = 4096;
  uint32_t clip_shift = 2;
  uint32_t spread_shift = 3;
  uint32_t nyquist_shift = 6;
  uint32_t dc_shift = 8;
  uint32_t conc_shift = 2;
  uint32_t conv_threshold = 64;
  uint32_t conv_count = 4;
  uint32_t div_threshold = 1024;
  uint32_t div_count = 8;
  uint32_t starve_limit = 8192;

  // From the raw register values, indexed by register offset
  template <typename Read>
  static LoopConfig from_registers(Read read);
};

// The fields of `now` that an update reads in cycle u0 + `since_start`
// go into `held`
void read_config(LoopConfig& held, const LoopConfig& now, uint64_t since_start);

// Gear count k and learned updates u in the current gear
struct Gear {
  uint32_t k = 0;
  uint32_t u = 0;
};

// Run counter and flag of a convergence or divergence monitor
struct Monitor {
  uint32_t run = 0;
  bool flag = false;
};

// A learned update seen by a monitor: the run grows on a hit and restarts
// otherwise, and the flag follows the new run. Returns true when the flag
// rose.
bool monitor_update(Monitor& monitor, bool hit, uint32_t count);

// Number of bits of a value >= 0 (zero for zero), and the position of its
// leading one (zero for zero)
int bits(Wide value);
int lead(Wide value);

// x for x >= 0 and -x - 1 for x < 0
Wide mag(Wide value);

// Shift right by `shift`, or left by -shift, rounding towards minus infinity
Wide shift_signed(Wide value, int shift);

// Words of `width` bits: saturation, and sh(x, k), a right shift for k >= 0
// and a left shift that saturates to the word for k < 0. sat_word and
// shift_word are the 20-bit forms.
Wide sat_width(Wide value, int width);
Wide shift_width(Wide value, int shift, int width);
Wide sat_word(Wide value);
Wide shift_word(Wide value, int shift);

// Class shifts, mantissas and their sums
struct Mantissas {
  int e = 0;  // window products P and R
  int f = 0;  // lane sums M
  std::array<Wide, kLanes> p{};
  std::array<Wide, kLanes> r{};
  std::array<Wide, kLanes> m{};
  Wide sp = 0;
  Wide sr = 0;
  Wide sm = 0;

  // Deviations from the lane mean, sixteen times
  Wide dp(int lane) const { return 16 * p[lane] - sp; }
  Wide dr(int lane) const { return 16 * r[lane] - sr; }
  Wide dm(int lane) const { return 16 * m[lane] - sm; }
};
Mantissas mantissas(const StatSums& sums);

// Reason of each loop, kReasonLearned when it learns
std::array<uint32_t, kLoops> update_reasons(const StatSums& sums, uint32_t log_windows,
                                            const LoopConfig& config,
                                            const LaneValues& active_offsets);
bool offset_test(const StatSums& sums, const LaneValues& active_offsets);
bool concentration_test(const StatSums& sums, uint32_t log_windows, uint32_t conc_shift);

// Errors n[l] of each loop, 20-bit words
LaneErrors offset_errors(const StatSums& sums);
LaneErrors gain_errors(const StatSums& sums);
LaneErrors skew_errors(const StatSums& sums);

// Rounding dither
uint16_t dither_lfsr_step(uint16_t state);
int64_t dither(uint16_t state, uint32_t shift);

// Shift of a loop in its current gear, and the gear after a learned update
uint32_t loop_shift(const LoopConfig::Step& step, const Gear& gear);
void advance_gear(Gear& gear, const LoopConfig::Step& step);
Gear restored_gear(const LoopConfig::Step& step);

// The zero-sum rule on a vector of new values within lo..hi. Each spread
// pass shares the sum among the lanes not at the limit it pushes toward,
// the remainder going to the first of them from lane `start` on. The settle
// pass then carries what clamps left from lane to lane in the same order,
// so the result always sums to zero.
constexpr int kZeroSumPasses = 2;
LaneValues zero_sum(const std::array<int64_t, kLanes>& values, int32_t lo, int32_t hi,
                    uint32_t start);

// Range of a loop's coefficients when it learns
struct Range {
  int32_t lo;
  int32_t hi;
};
Range loop_range(CoefKind kind);

// Step limit of a loop in gear k: STEP_MAX, or STEP_MAX >> k for skew
uint32_t step_limit(CoefKind kind, const LoopConfig::Step& step, const Gear& gear);

// One loop that learns: new vector, largest step and clamp flag. The dither
// LFSR takes its sixteen steps before every lane. `limit` bounds the step
// before leakage.
struct LoopResult {
  LaneValues next{};
  uint32_t largest_step = 0;
  bool clamped = false;
};
LoopResult loop_step(const LaneErrors& errors, const LaneValues& active, int32_t lo,
                     int32_t hi, uint32_t shift, const LoopConfig::Step& step, uint32_t limit,
                     uint32_t start, uint16_t& lfsr);

// A whole update from the statistics and the active set
struct UpdateResult {
  std::array<uint32_t, kLoops> reason{};
  std::array<bool, kLoops> learned{};
  std::array<uint32_t, kLoops> largest_step{};
  std::array<bool, kLoops> clamped{};
  CoefSet next;
};
UpdateResult compute_update(const StatSums& sums, uint32_t log_windows, const LoopConfig& config,
                            const CoefSet& active, const std::array<Gear, kLoops>& gears,
                            uint32_t update_count, uint16_t& lfsr);

// The loop engine of the block, stepped at every clock edge after the
// statistics.
//
// The update starts in cycle u0 = n_last + 48 and reads each configuration
// field in its own cycle of the update (read_config), as the field stands
// in that cycle. Its results are computed at the edge that ends cycle
// u0 + 4096, once the skew loop's fields are read, from the sums and the
// active set, which cannot change during an update. The 48 shadow values
// are written at that edge. The design writes them inside the slot of their
// loop, up to cycle u0 + 7935, so shadow_open() tells when the SHADOW
// registers are not fixed. The commit takes effect in cycle a, which the
// statistics decide, and UPDATE_COUNT, UPDATE_DONE, the health fields with
// the monitors, their IRQ_STATUS bits and the gear counts take their new
// values at the edge that ends cycle a.
//
// A snapshot walk holds the bank's read port for 48 cycles. Every slot of
// the update absorbs six walks, and with more in one slot the later phases
// may run late, so the commit may come after n_last + 8192 once the last
// phase has ended. The model cannot time the phases, so from the first
// cycle in which it would commit up to n_last + 8192 + 48 W, for W walks
// during the update, commit_open() is true and the commit follows the
// design's choice, given through the Model. The bank port and the SHADOW
// registers stay open up to the commit.
//
// REASON reads 9 from the cycle after n_last + 8192 while the commit waits
// for the snapshot lock. Whether it already reads 9 in cycle n_last + 8192
// is not fixed, so reason_open() leaves that one cycle unchecked.
//
// The starvation counter counts at every edge that ends a cycle in TRACK
// and restarts at every edge at which an accumulation starts.
class LoopEngine {
 public:
  struct Inputs {
    const Statistics* statistics = nullptr;
    bool track = false;        // TRACK in force in this cycle
    bool track_next = false;   // TRACK in force after this edge
    bool soft_reset = false;   // a soft reset acts at this edge
    bool started = false;      // an accumulation starts at this edge
    bool restore_match = false;
    bool snap_lock = false;    // STATUS.SNAP_LOCK in this cycle
    bool snapshot_in_flight = false;
    LoopConfig config;         // as it stands in this cycle
    CoefSet active;            // as it stands in this cycle
  };

  void reset();

  // The edge at the end of cycle `cycle`. Returns true when the loop's
  // commit takes effect in this cycle, so the bank's commit window follows.
  bool clock(uint64_t cycle, const Inputs& inputs, CoefBank& bank);

  // Whether clock() will return true for the current cycle `cycle`, from
  // the state before its edge
  bool commit_due(uint64_t cycle, const Statistics& statistics, bool snap_lock,
                  bool soft_reset) const {
    return phase_ == Phase::kComputed && !soft_reset &&
           statistics.loop_commit_due(cycle, snap_lock);
  }

  // Whether the commit may wait for late phases in cycle `cycle`
  bool commit_open(uint64_t cycle) const {
    return phase_ == Phase::kComputed && walks_late() && cycle <= latest_commit();
  }
  uint64_t walks() const { return walks_; }
  bool walks_late() const;
  uint64_t latest_commit() const;

  // Registers as they read in the current cycle
  bool busy() const { return phase_ != Phase::kIdle; }
  uint32_t health(int loop) const;
  uint32_t update_count() const { return update_count_; }
  uint32_t gear() const;
  uint32_t irq_events() const { return irq_events_; }

  // Bounds of the last update, by the cycle in which a read takes its data
  bool bank_port_bounded(uint64_t cycle) const;
  bool shadow_open(uint64_t cycle) const;
  bool reason_open(uint64_t cycle) const;

  // Introspection for tests
  uint16_t lfsr() const { return lfsr_; }
  const std::array<Gear, kLoops>& gears() const { return gears_; }
  const UpdateResult& last_result() const { return result_; }
  uint64_t update_start() const { return start_; }
  uint64_t commit_cycle() const { return commit_; }
  uint64_t updates_started() const { return updates_started_; }
  uint64_t starve_count() const { return starve_count_; }
  const Monitor& converged(int loop) const { return health_[loop].converged; }
  const Monitor& diverged(int loop) const { return health_[loop].diverged; }

 private:
  enum class Phase { kIdle, kStarting, kComputed, kCommitting };
  static constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

  struct Health {
    bool learned = false;
    uint32_t reason = 0;
    bool clamped = false;
    uint32_t updates = 0;
    uint32_t last_step = 0;
    Monitor converged;
    Monitor diverged;
  };

  void clear_calibration();
  void count_starvation(const Inputs& inputs);
  void compute(const Inputs& inputs, CoefBank& bank);
  void commit(uint64_t cycle);

  Phase phase_ = Phase::kIdle;
  std::array<Health, kLoops> health_{};
  std::array<Gear, kLoops> gears_{};
  uint16_t lfsr_ = kDitherSeed;
  uint32_t update_count_ = 0;
  uint32_t irq_events_ = 0;
  uint64_t starve_count_ = 0;
  UpdateResult result_;
  LoopConfig config_;  // fields as the update read them

  // Cycles of the update in flight or the last one
  uint64_t last_window_ = 0;
  uint64_t start_ = kNever;
  uint64_t shadow_until_ = 0;
  uint64_t wait_from_ = kNever;
  uint64_t commit_ = kNever;
  uint64_t commit_end_ = 0;
  uint64_t updates_started_ = 0;

  // Snapshot walks of the update, in all and by slot
  static constexpr int kSlots = 5;
  static constexpr uint64_t kWalksAbsorbed = 6;
  static constexpr uint64_t kWalkDelay = 48;
  void count_walk(uint64_t first_cycle);
  bool in_flight_before_ = false;
  uint64_t walks_ = 0;
  std::array<uint64_t, kSlots> slot_walks_{};
};

template <typename Read>
LoopConfig LoopConfig::from_registers(Read read) {
  auto bits = [](uint32_t value, int lsb, int width) {
    return (value >> lsb) & ((1u << width) - 1u);
  };
  const uint32_t step_regs[kLoops] = {TIC_REG_OFFSET_STEP, TIC_REG_GAIN_STEP, TIC_REG_SKEW_STEP};
  const uint32_t max_regs[kLoops] = {TIC_REG_OFFSET_STEP_MAX, TIC_REG_GAIN_STEP_MAX,
                                     TIC_REG_SKEW_STEP_MAX};
  LoopConfig config;
  config.loop_enable = bits(read(TIC_REG_UPDATE_CFG), TIC_UPDATE_CFG_LOOP_ENABLE_LSB, kLoops);
  for (int loop = 0; loop < kLoops; ++loop) {
    const uint32_t step = read(step_regs[loop]);
    config.step[loop].shift_start = bits(step, TIC_STEP_SHIFT_START_LSB, 5);
    config.step[loop].shift_final = bits(step, TIC_STEP_SHIFT_FINAL_LSB, 5);
    config.step[loop].gear_updates = bits(step, TIC_STEP_GEAR_UPDATES_LSB, 8);
    config.step[loop].leak_shift = bits(step, TIC_STEP_LEAK_SHIFT_LSB, 5);
    config.step[loop].step_max = bits(read(max_regs[loop]), 0, 16);
  }
  config.power_floor = bits(read(TIC_REG_POWER_FLOOR), 0, 24);
  config.clip_shift = bits(read(TIC_REG_CLIP_CFG), 0, 5);
  const uint32_t freeze = read(TIC_REG_FREEZE_CFG);
  config.spread_shift = bits(freeze, TIC_FREEZE_SPREAD_SHIFT_LSB, 5);
  config.nyquist_shift = bits(freeze, TIC_FREEZE_NYQUIST_SHIFT_LSB, 5);
  config.dc_shift = bits(freeze, TIC_FREEZE_DC_SHIFT_LSB, 5);
  config.conc_shift = bits(freeze, TIC_FREEZE_CONC_SHIFT_LSB, 5);
  const uint32_t conv = read(TIC_REG_CONV_CFG);
  const uint32_t diverge = read(TIC_REG_DIV_CFG);
  config.conv_threshold = bits(conv, TIC_MONITOR_THRESHOLD_LSB, 16);
  config.conv_count = bits(conv, TIC_MONITOR_COUNT_LSB, 8);
  config.div_threshold = bits(diverge, TIC_MONITOR_THRESHOLD_LSB, 16);
  config.div_count = bits(diverge, TIC_MONITOR_COUNT_LSB, 8);
  config.starve_limit = bits(read(TIC_REG_STARVE_LIMIT), 0, 24);
  return config;
}

}  // namespace tic

#endif  // TIC_LOOP_MODEL_H
