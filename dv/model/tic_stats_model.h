// Capture and calibration statistics, stepped per input word
#ifndef TIC_STATS_MODEL_H
#define TIC_STATS_MODEL_H

#include <array>
#include <cstdint>

#include "tic_model.h"

namespace tic {

// Statistics window of the register map
constexpr uint32_t kStatPairBase = 0x400u;  // P low, P high, R low, R high
constexpr uint32_t kStatLaneSumBase = 0x500u;
constexpr uint32_t kStatCount = 0x540u;
constexpr uint32_t kStatClip = 0x544u;
constexpr uint32_t kStatConcBlocks = 0x548u;
constexpr uint32_t kStatConcSum = 0x54Cu;
constexpr uint32_t kStatConcSquareLow = 0x550u;
constexpr uint32_t kStatConcSquareHigh = 0x554u;
constexpr uint32_t kWindowCountOffset = 0x074u;

// Capture schedule
constexpr int kCaptureLfsrBits = 23;
constexpr uint32_t kCaptureSeed = 0x5A5A5Au;
constexpr int kCandidateSteps = 5;
constexpr uint64_t kWindowSpacingMin = 32;
constexpr int kWindowSamples = kLanes + 1;

// Statistics widths and limits
constexpr int32_t kTapLimit = 4095;
constexpr uint32_t kLaneSumWords = 1u << 18;
constexpr uint32_t kConcWords = 1u << 16;
constexpr uint32_t kConcBlockWords = 64;
constexpr int kConcBlockShift = 7;
constexpr int kPowerBits = 40;
constexpr int kPairBits = 41;
constexpr int kLaneSumBits = 31;
constexpr int kConcSumBits = 23;
constexpr int kConcSquareBits = 36;

// Cycles after word n from which a statistic includes it: exactly for the
// lane sums, at the latest for the others
constexpr uint64_t kLaneSumDelay = 8;
constexpr uint64_t kConcDelay = 40;
constexpr uint64_t kWindowDelay = 48;

// Commit of the loop engine, counted from the last window
constexpr uint64_t kLoopCommitDelay = 8192;

// A STAT_P or STAT_R read completes at most this many cycles after its
// access phase starts
constexpr uint64_t kPairReadLimit = 192;

// One step of the capture LFSR, x^23 + x^18 + 1
uint32_t capture_lfsr_step(uint32_t state);

// Statistics tap of one output sample, s = max(y >>> 1, -4095)
int32_t tap_sample(int32_t y);

// Window level L = min(2 * QUAL_LEVEL, 4095) and the saturation to it
int32_t window_level(uint32_t qual_level);
int32_t level_saturate(int32_t s, int32_t level);

// Sums of one accumulation
struct StatSums {
  std::array<uint64_t, kLanes> power{};    // P, 40 bits
  std::array<int64_t, kLanes> pair{};      // R, 41 bits signed
  std::array<int64_t, kLanes> lane_sum{};  // M, 31 bits signed
  uint32_t count = 0;                      // C
  uint32_t clip = 0;                       // CL
  uint32_t blocks = 0;                     // J
  int64_t block_sum = 0;                   // BS
  uint64_t block_square = 0;               // BQ
  uint32_t windows = 0;                    // WINDOW_COUNT
};

// Products of one kept window, v[0..15] of word n and v[16] of word n+1
using WindowSamples = std::array<int32_t, kWindowSamples>;
void add_window(StatSums& sums, const WindowSamples& v);

// Register view of the sums, or false for an offset outside the window
bool stat_register(const StatSums& sums, uint32_t offset, uint32_t* value);

// Bits that a statistics register defines, sign extension included. The
// others read as zero.
uint32_t stat_defined_bits(uint32_t offset);

// Word n is taken in at the edge that ends cycle n+7, once its tap, the tap
// of word n+1 and the flags of words n-1 to n+2 are known, so STAT_M and
// STAT_COUNT show it from cycle n+8 exactly, neither earlier nor later, and
// exact() holds for them in every cycle. The concentration sums and the
// window statistics are bound only by their latest cycle (40 and 48 cycles
// after the word), so those registers are left unchecked from the word that
// changes them until that bound. When TRACK is left at the end of cycle m,
// words up to m are still taken in and the sums then hold, so they stay
// exact.
//
// The lane RAM port is used by the windows and by the loop engine's pass
// after the last window. The specification bounds only the latest cycle of
// each, so port_may_be_busy() is generous: a window at word n may hold the
// port from cycle n until its products are in the RAM, and the loop's pass
// may hold it until the loop commits.
class Statistics {
 public:
  using Lanes = std::array<int32_t, kLanes>;

  // Capture fields of the configuration registers
  struct Config {
    uint32_t log_windows = 12;
    uint32_t qual_level = 1920;
    uint32_t agc_holdoff = 256;
    uint32_t rx_holdoff = 256;
  };

  // One cycle as the calibration side sees it
  struct Inputs {
    bool adc_valid = false;
    Lanes adc{};
    bool rx_window = false;
    bool agc_step = false;
    Lanes out{};              // output word of this cycle, input word c-6
    bool track = false;       // TRACK in force in this cycle
    bool track_next = false;  // TRACK in force after this edge
    bool soft_reset = false;  // a soft reset acts at this edge
    bool snap_lock = false;
    bool program_late = false;  // the loop's last phase may not have ended
    Config config;
  };

  void reset();

  // The edge at the end of cycle `cycle`
  void clock(uint64_t cycle, const Inputs& inputs);

  // STAT_* and WINDOW_COUNT as they read in the current cycle
  bool maps(uint32_t offset) const;
  uint32_t read(uint32_t offset) const;
  uint32_t window_count() const { return sums_.windows; }

  // The loop's commit took effect in the cycle of the last clock()
  bool loop_committed() const { return loop_committed_; }

  // An accumulation started in the cycle of the last clock()
  bool started() const { return started_; }

  // Whether the loop's commit takes effect in the current cycle `cycle`,
  // given STATUS.SNAP_LOCK in it and no soft reset acting at its edge
  bool loop_commit_due(uint64_t cycle, bool snap_lock) const {
    return ended_ && cycle >= commit_cycle_ && !snap_lock;
  }

  // Whether the specification fixes the value of the register at `offset`
  // in every cycle from `since` up to the current one
  bool exact(uint32_t offset, uint64_t since) const;

  // Last word taken into the lane sums, which STAT_M and STAT_COUNT show
  // from cycle lane_sums_word() + kLaneSumDelay
  uint64_t lane_sums_word() const { return lane_sums_word_; }

  // Whether a window or the loop engine may still hold a STAT_P or STAT_R
  // read in the current cycle `cycle`
  bool port_may_be_busy(uint64_t cycle) const;

  // Introspection for tests
  const StatSums& sums() const { return sums_; }
  // An accumulation in progress in TRACK, not one whose last words are
  // still being taken in after TRACK was left
  bool collecting() const { return collecting_ && stop_word_ == kNoStop; }
  bool ended() const { return ended_; }
  uint64_t first_candidate() const { return first_candidate_; }
  uint64_t last_candidate() const { return last_candidate_; }
  uint64_t next_candidate() const { return next_candidate_; }
  uint64_t last_window() const { return last_window_; }
  uint32_t target_windows() const { return target_windows_; }
  uint32_t lfsr() const { return lfsr_; }
  uint64_t candidates() const { return candidates_; }
  uint64_t tight_pairs() const { return tight_pairs_; }
  uint64_t accumulations() const { return accumulations_; }
  bool holdoff_running() const { return agc_left_ > 0 || rx_left_ > 0; }

 private:
  // What the capture side knows of one input word
  struct WordInfo {
    bool good = false;
    bool clip = false;
    Lanes tap{};
  };
  static constexpr int kHistory = 16;
  static constexpr uint64_t kNoStop = ~uint64_t{0};

  // Register groups that change together
  enum Group { kLaneSums, kConc, kWindows, kGroups };

  WordInfo& word(uint64_t n) { return words_[n % kHistory]; }
  const WordInfo& word(uint64_t n) const { return words_[n % kHistory]; }
  bool qualified(uint64_t n) const;
  void sample_inputs(uint64_t cycle, const Inputs& inputs);
  void process_word(uint64_t n);
  void settle(Group group, uint64_t from);
  void clear(uint64_t visible);
  void start(uint64_t cycle, const Config& config);
  static Group group_of(uint32_t offset);

  std::array<WordInfo, kHistory> words_{};

  // Hold-off counters and the receive window of the cycle before
  bool rx_before_ = false;
  uint32_t rx_left_ = 0;
  uint32_t agc_left_ = 0;

  // Schedule
  uint32_t lfsr_ = kCaptureSeed;
  bool collecting_ = false;
  bool ended_ = false;
  uint64_t first_candidate_ = 0;
  uint64_t next_candidate_ = 0;
  uint64_t last_candidate_ = 0;
  uint64_t last_window_ = 0;
  uint64_t commit_cycle_ = 0;
  uint32_t target_windows_ = 0;
  bool loop_committed_ = false;
  bool started_ = false;
  int32_t level_ = 0;
  uint64_t stop_word_ = kNoStop;  // last word once TRACK has been left

  // Last cycle in which a known window or loop pass may use the lane RAM port
  uint64_t port_busy_until_ = 0;
  bool port_used_ = false;

  // Sums and the partial concentration block
  StatSums sums_;
  int64_t block_acc_ = 0;
  uint32_t conc_words_ = 0;

  // First cycle from which each group is certain
  std::array<uint64_t, kGroups> certain_from_{};
  uint64_t lane_sums_word_ = 0;

  // Counters for tests
  uint64_t candidates_ = 0;
  uint64_t tight_pairs_ = 0;
  uint64_t accumulations_ = 0;
  bool previous_kept_ = false;
};

}  // namespace tic

#endif  // TIC_STATS_MODEL_H
