// Calibration statistics tests
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"
#include "tb_loop.h"
#include "tic_regs.h"
#include "tic_stats_model.h"

namespace tb {

namespace {

constexpr double kTwoPi = 6.283185307179586;
constexpr uint32_t kModeMask = TIC_STATUS_MODE_MASK;
constexpr unsigned kModesAway[3] = {TIC_MODE_FREEZE, TIC_MODE_BYPASS, TIC_MODE_FOREGROUND};

// Input words of the statistics tests: a tone with a little noise, and the
// disturbances a test switches on while an accumulation runs
class StatSource {
 public:
  explicit StatSource(Bench& bench) : env_(bench.env) {
    bench.adc.enabled = false;
    id_ = env_.add_driver([this](Env&) { next(); });
    retune();
  }
  ~StatSource() { env_.remove(id_); }
  StatSource(const StatSource&) = delete;
  StatSource& operator=(const StatSource&) = delete;

  // A new tone, below the clip codes with its noise and DC
  void retune() {
    amplitude_ = 2047.0 * std::uniform_real_distribution<double>(0.05, 0.94)(env_.rng);
    frequency_ = std::uniform_real_distribution<double>(0.01, 0.49)(env_.rng);
    phase_ = kTwoPi * std::uniform_real_distribution<double>(0.0, 1.0)(env_.rng);
    dc_ = static_cast<double>(env_.uniform_signed(-40, 40));
  }

  // Receive window held low until the configuration is written
  bool radio_on = false;

  // A single AGC strobe in this cycle, whatever `disturb` says
  uint64_t agc_at = UINT64_MAX;

  // Disturbances, each a chance per cycle while `disturb` is set
  bool disturb = false;
  double drop_rate = 0.0;  // adc_valid low for 1..3 cycles
  double rx_gap_rate = 0.0;
  uint64_t rx_gap_max = 2000;
  double agc_rate = 0.0;
  double clip_rate = 0.0;  // a burst of raw clip codes
  uint64_t clip_max = 40;

  uint64_t drops = 0;
  uint64_t rx_gaps = 0;
  uint64_t agc_steps = 0;
  uint64_t clip_bursts = 0;

 private:
  void next() {
    tic::PortIn& in = env_.in;
    if (disturb) start_disturbances();

    bool valid = true;
    if (drop_left_ > 0) {
      --drop_left_;
      valid = false;
    }
    in.adc_valid = valid;
    in.rx_window = radio_on && rx_gap_left_ == 0;
    if (rx_gap_left_ > 0) --rx_gap_left_;
    in.agc_step = agc_now_ || env_.cycle() == agc_at;
    agc_now_ = false;

    const bool clipping = clip_left_ > 0;
    if (clipping) --clip_left_;
    for (int k = 0; k < tic::kLanes; ++k) {
      const double m = static_cast<double>(sample_++);
      double x = dc_ + amplitude_ * std::sin(kTwoPi * frequency_ * m + phase_) +
                 static_cast<double>(env_.uniform_signed(-6, 6));
      if (clipping && ((clip_lanes_ >> k) & 1u)) x = (clip_lanes_ >> (16 + k)) & 1u ? 2047 : -2048;
      const long code = std::clamp(std::lround(x), long{kSampleMin}, long{kSampleMax});
      in.adc[k] = static_cast<int32_t>(code);
      if (!valid) in.adc[k] = static_cast<int32_t>(env_.uniform_signed(kSampleMin, kSampleMax));
    }
  }

  void start_disturbances() {
    if (drop_left_ == 0 && env_.chance(drop_rate)) {
      drop_left_ = env_.uniform(1, 3);
      ++drops;
    }
    if (rx_gap_left_ == 0 && env_.chance(rx_gap_rate)) {
      rx_gap_left_ = env_.uniform(1, rx_gap_max);
      ++rx_gaps;
    }
    if (env_.chance(agc_rate)) {
      agc_now_ = true;
      ++agc_steps;
    }
    if (clip_left_ == 0 && env_.chance(clip_rate)) {
      clip_left_ = env_.uniform(1, clip_max);
      clip_lanes_ = env_.chance(0.3) ? 0xFFFFu : static_cast<uint32_t>(env_.uniform(1, 0xFFFF));
      clip_lanes_ |= static_cast<uint32_t>(env_.uniform(0, 0xFFFF)) << 16;
      ++clip_bursts;
    }
  }

  Env& env_;
  int id_;
  uint64_t sample_ = 0;
  double amplitude_ = 0.0;
  double frequency_ = 0.0;
  double phase_ = 0.0;
  double dc_ = 0.0;
  uint64_t drop_left_ = 0;
  uint64_t rx_gap_left_ = 0;
  bool agc_now_ = false;
  uint64_t clip_left_ = 0;
  uint32_t clip_lanes_ = 0;  // lanes in bits 15:0, positive code in bits 31:16
};

// Last window word of a first accumulation whose every candidate is kept,
// with the LFSR written out bit by bit from x^23 + x^18 + 1
uint64_t last_window_from_seed(uint64_t first, uint32_t windows) {
  std::array<bool, 23> bit{};
  for (int i = 0; i < 23; ++i) bit[i] = (0x5A5A5Au >> i) & 1u;
  uint64_t word = first;
  for (uint32_t window = 1; window < windows; ++window) {
    for (int step = 0; step < 5; ++step) {
      const bool feedback = bit[22] != bit[17];
      for (int i = 22; i > 0; --i) bit[i] = bit[i - 1];
      bit[0] = feedback;
    }
    uint64_t spacing = 32;
    for (int i = 0; i < 5; ++i) spacing += static_cast<uint64_t>(bit[i]) << i;
    word += spacing;
  }
  return word;
}

// Every statistics register, WINDOW_COUNT first
std::vector<uint32_t> stat_addresses() {
  std::vector<uint32_t> addresses = {TIC_REG_WINDOW_COUNT};
  for (uint32_t addr = TIC_REG_STAT_FIRST; addr <= TIC_REG_STAT_LAST; addr += 4) {
    addresses.push_back(addr);
  }
  return addresses;
}

std::string stat_name(uint32_t addr) {
  static const char* const pair_names[] = {"STAT_P_LOW", "STAT_P_HIGH", "STAT_R_LOW",
                                           "STAT_R_HIGH"};
  static const char* const other_names[] = {"STAT_COUNT",       "STAT_CLIP",
                                            "STAT_CONC_BLOCKS", "STAT_CONC_SUM",
                                            "STAT_CONC_SQ_LOW", "STAT_CONC_SQ_HIGH"};
  if (addr == TIC_REG_WINDOW_COUNT) return "WINDOW_COUNT";
  if (addr < tic::kStatLaneSumBase) {
    const uint32_t index = (addr - TIC_REG_STAT_FIRST) / 4u;
    return std::string(pair_names[index % 4u]) + "[" + std::to_string(index / 4u) + "]";
  }
  if (addr < tic::kStatCount) {
    return "STAT_M[" + std::to_string((addr - tic::kStatLaneSumBase) / 4u) + "]";
  }
  return other_names[(addr - tic::kStatCount) / 4u];
}

// One accumulation after another, with the host's side of each
class StatsRun {
 public:
  explicit StatsRun(Bench& bench_in)
      : bench(bench_in),
        env(bench_in.env),
        host(bench_in.host),
        apb(bench_in.apb),
        source(bench_in) {}

  Bench& bench;
  Env& env;
  Host& host;
  Apb& apb;
  StatSource source;

  unsigned log_windows = 12;
  uint32_t qual_level = TIC_RESET_QUAL_LEVEL;
  uint32_t holdoff = TIC_RESET_HOLDOFF;

  // QUAL_LEVEL and HOLDOFF rewritten now and then while a hold-off runs.
  // The largest QUAL_LEVEL written bounds the window samples.
  bool rewrite = false;
  uint32_t qual_level_bound = TIC_RESET_QUAL_LEVEL;
  uint64_t holdoff_rewrites = 0;
  uint64_t level_rewrites = 0;

  const tic::Statistics& stats() const { return env.model.statistics(); }
  uint32_t windows_wanted() const { return 1u << log_windows; }

  // Configuration and a fresh coefficient set, written outside TRACK with the
  // receive window low, so no hold-off runs across a change of HOLDOFF
  void configure() {
    source.radio_on = false;
    env.step(8);
    host.write(TIC_REG_UPDATE_CFG, log_windows);  // every loop disabled
    host.write(TIC_REG_QUAL_LEVEL, qual_level);
    host.write(TIC_REG_HOLDOFF, holdoff);
    host.set_mode(TIC_MODE_FOREGROUND);
    tic::CoefSet set;
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      set.offset[lane] = static_cast<int32_t>(env.uniform_signed(-2048, 2047));
      set.gain[lane] = static_cast<int32_t>(env.uniform_signed(-1966, 1966));
      set.skew[lane] = static_cast<int32_t>(env.uniform_signed(-1500, 1500));
    }
    host.load_shadow(set);
    host.command(TIC_CMD_COMMIT);
    env.step(8);
    host.set_mode(TIC_MODE_FREEZE);
    source.radio_on = true;
  }

  // Returns the cycle in which MODE_REQ was written. The first candidate c0
  // reaches the lane sums from cycle c0 + 8 exactly, so a lane-sum read
  // with its access phase in c0 + 7 must still read zero.
  uint64_t enter_track() {
    const ApbResult result = host.set_mode(TIC_MODE_TRACK);
    if (!stats().collecting()) fail("no accumulation started on entering TRACK");
    const uint64_t first = stats().first_candidate();
    const uint32_t addr = lane_sum_address(edge_reads % 2 == 0);
    const uint32_t value = lane_sum_read_at(first + tic::kLaneSumDelay - 1, addr,
                                            "start of the accumulation");
    if (value != 0) {
      fail(stat_name(addr) + " reads " + hex(value) + " in cycle c0 + 7 of the accumulation "
           "whose first candidate c0 = " + std::to_string(first) + ", before word c0 is due");
    }
    return result.done;
  }

  // STAT_COUNT, or the STAT_M of a random lane
  uint32_t lane_sum_address(bool count) {
    if (count) return tic::kStatCount;
    return TIC_REG_STAT_M(static_cast<uint32_t>(env.uniform(0, tic::kLanes - 1)));
  }

  // A STAT_M or STAT_COUNT read whose access phase is in cycle `access`,
  // which the model must fix exactly
  uint32_t lane_sum_read_at(uint64_t access, uint32_t addr, const std::string& what) {
    if (env.cycle() + 1 > access) {
      fail(what + ": test too late to set up a lane-sum read for cycle " + std::to_string(access));
    }
    apb.start_at = access - 1;
    const uint64_t checked = env.checked_stat_reads();
    const ApbResult result = apb.read(addr);
    if (result.error || result.setup + 1 != access || result.waits != 1) {
      fail(what + ": " + stat_name(addr) + " read set up in cycle " +
           std::to_string(result.setup) + " with " + std::to_string(result.waits) +
           " wait states, meant for an access phase in " + std::to_string(access) +
           (result.error ? ", PSLVERR" : ""));
    }
    if (env.checked_stat_reads() != checked + 1) {
      fail(what + ": the model did not fix " + stat_name(addr) + " in cycle " +
           std::to_string(access));
    }
    ++edge_reads;
    return result.data;
  }

  // A random statistics read now and then, exact or not as the model says
  void poke() {
    if (stats().sums().windows >= quiet_from) return;
    if (rewrite) rewrite_config();
    if (!env.chance(0.002)) return;
    const std::vector<uint32_t> addresses = stat_addresses();
    const uint32_t addr = addresses[env.uniform(0, addresses.size() - 1)];
    const ApbResult result = apb.read(addr);
    if (addr >= TIC_REG_STAT_FIRST && addr < tic::kStatLaneSumBase &&
        static_cast<uint64_t>(result.waits) > tic::kPairReadLimit) {
      fail("cycle " + std::to_string(result.done) + ": " + stat_name(addr) + " read waited " +
           std::to_string(result.waits) + " cycles, more than the specified " +
           std::to_string(tic::kPairReadLimit));
    }
  }

  // A new HOLDOFF while a hold-off runs, which must keep its own length,
  // and now and then a new QUAL_LEVEL, which waits for the next start
  void rewrite_config() {
    if (stats().holdoff_running() && env.chance(0.002)) {
      const uint32_t agc = static_cast<uint32_t>(env.uniform(0, 600));
      const uint32_t rx = static_cast<uint32_t>(env.uniform(0, 600));
      holdoff = (rx << TIC_HOLDOFF_RX_LSB) | (agc << TIC_HOLDOFF_AGC_LSB);
      host.write(TIC_REG_HOLDOFF, holdoff);
      ++holdoff_rewrites;
    }
    if (stats().collecting() && env.chance(0.0001)) {
      qual_level = random_level();
      qual_level_bound = std::max(qual_level_bound, qual_level);
      host.write(TIC_REG_QUAL_LEVEL, qual_level);
      ++level_rewrites;
    }
  }

  uint32_t random_level() {
    switch (env.uniform(0, 3)) {
      case 0:
        return TIC_RESET_QUAL_LEVEL;
      case 1:
        return 4095;
      default:
        return static_cast<uint32_t>(env.uniform(400, 2047));
    }
  }

  // Steps until the model has counted `windows` windows of this accumulation
  void run_until_windows(uint32_t windows) {
    const uint64_t accumulation = stats().accumulations();
    while (stats().collecting() && stats().sums().windows < windows) {
      env.step();
      poke();
    }
    if (stats().accumulations() != accumulation) fail("accumulation restarted unexpectedly");
  }

  // Runs the accumulation to its end under the snapshot lock, so the loop
  // commit waits and the next accumulation does not clear the sums. The
  // lock is taken at a random point, at the latest a few windows before the
  // end.
  //
  // When the test knows the last word n_last in advance, it reads a lane
  // sum with its access phase in n_last + 8, the first cycle that must show
  // the word, and returns the address and value read.
  std::pair<uint32_t, uint32_t> finish_accumulation(uint64_t last_word = 0) {
    const uint32_t before_end = static_cast<uint32_t>(env.uniform(4, 32));
    const uint32_t lock_at = env.chance(0.3) ? 0 : windows_wanted() - before_end;

    // A STAT_P read can take 192 cycles, so reads stop eight windows before
    // the end to keep the bus free for the read in cycle n_last + 8
    if (last_word != 0) quiet_from = windows_wanted() - 8;
    run_until_windows(lock_at);
    if (!stats().collecting()) fail("accumulation ended before the snapshot lock was taken");
    host.command(TIC_CMD_SNAPSHOT);
    std::pair<uint32_t, uint32_t> edge{0, 0};
    if (last_word != 0) {
      run_until_windows(windows_wanted() - 1);
      quiet_from = UINT32_MAX;
      edge.first = lane_sum_address(edge_reads % 2 == 0);
      edge.second = lane_sum_read_at(last_word + tic::kLaneSumDelay, edge.first,
                                     "end of the accumulation");
      if (stats().last_window() != last_word) {
        fail("the last window is at word " + std::to_string(stats().last_window()) +
             ", the schedule from the LFSR seed gives " + std::to_string(last_word));
      }
    }
    run_until_windows(windows_wanted());
    if (!stats().ended()) {
      fail("accumulation did not end (mode " + std::to_string(env.model.mode()) + ")");
    }
    source.disturb = false;
    return edge;
  }

  // Reads every statistics register once the last window has settled and
  // compares it with the model, listing every register that differs
  std::vector<uint32_t> read_back(const std::string& what) {
    const uint64_t settled = stats().last_window() + tic::kWindowDelay + 1;
    if (env.cycle() < settled) env.step(settled - env.cycle());

    std::vector<uint32_t> addresses = stat_addresses();
    std::shuffle(addresses.begin() + 1, addresses.end(), env.rng);
    std::vector<std::string> wrong;
    std::vector<uint32_t> values(tic::kStatConcSquareHigh + 4, 0);
    const uint64_t unchecked = env.unchecked_stat_reads();
    env.collect_reads(&wrong);
    for (const uint32_t addr : addresses) {
      const ApbResult result = apb.read(addr);
      if (result.error) wrong.push_back(stat_name(addr) + " failed with PSLVERR");
      values[addr] = result.data;
    }
    env.collect_reads(nullptr);
    if (env.unchecked_stat_reads() != unchecked) {
      fail(what + ": the model did not fix every statistic " +
           std::to_string(env.cycle() - stats().last_window()) + " cycles after the last window");
    }
    if (!wrong.empty()) {
      std::string list;
      for (size_t i = 0; i < wrong.size(); ++i) list += "\n  " + wrong[i];
      fail(what + ": " + std::to_string(wrong.size()) + " of " + std::to_string(addresses.size()) +
           " statistics registers differ from the model:" + list);
    }
    check_bounds(values, what);
    ++readbacks;
    return values;
  }

  // Relations the read values must satisfy whatever the model says
  void check_bounds(const std::vector<uint32_t>& values, const std::string& what) const {
    auto wide = [&](uint32_t low_addr) {
      const uint64_t low = values[low_addr];
      const uint64_t high = values[low_addr + 4];
      return static_cast<int64_t>((high << 32) | low);
    };
    const uint32_t windows = values[TIC_REG_WINDOW_COUNT];
    const uint32_t count = values[tic::kStatCount];
    const uint32_t blocks = values[tic::kStatConcBlocks];
    const int64_t level = tic::window_level(qual_level_bound);
    const int64_t block_sum = static_cast<int32_t>(values[tic::kStatConcSum]);
    const int64_t block_square = wide(tic::kStatConcSquareLow);
    std::string broken;
    if (windows != windows_wanted()) broken = "WINDOW_COUNT is not 2^LOG_WINDOWS";
    if (count < std::min(windows, tic::kLaneSumWords) || count > tic::kLaneSumWords) {
      broken = "STAT_COUNT out of range";
    }
    if (blocks != std::min(count, tic::kConcWords) / tic::kConcBlockWords) {
      broken = "STAT_CONC_BLOCKS is not C / 64";
    }
    if (values[tic::kStatClip] > windows) broken = "STAT_CLIP above the window count";
    if (block_sum * block_sum > static_cast<int64_t>(blocks) * block_square) {
      broken = "BS^2 above J * BQ";
    }
    std::array<int64_t, tic::kLanes> power{};
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      power[lane] = wide(TIC_REG_STAT_FIRST + 16u * lane);
      const int64_t mean = static_cast<int32_t>(values[tic::kStatLaneSumBase + 4u * lane]);
      if (power[lane] > static_cast<int64_t>(windows) * level * level) broken = "P above N * L^2";
      if (std::llabs(mean) > static_cast<int64_t>(count) * tic::kTapLimit) {
        broken = "M above C * 4095";
      }
    }
    for (int lane = 0; lane + 1 < tic::kLanes; ++lane) {
      // Exact in 128 bits, because R^2 reaches 2^80
      const __int128 pair = wide(TIC_REG_STAT_FIRST + 16u * lane + 8u);
      if (pair * pair > static_cast<__int128>(power[lane]) * power[lane + 1]) {
        broken = "R^2 above P[l] * P[l+1]";
      }
    }
    if (!broken.empty()) fail(what + ": " + broken);
  }

  // Reads one statistics register in the first cycle after a reset, which
  // must see it cleared
  void read_after_reset(uint64_t first_cycle, const std::string& what) {
    const std::vector<uint32_t> addresses = stat_addresses();
    const uint32_t addr = addresses[env.uniform(0, addresses.size() - 1)];
    apb.start_at = first_cycle;
    const uint64_t checked = env.checked_stat_reads();
    const ApbResult result = apb.read(addr);
    if (result.setup != first_cycle) {
      fail(what + ": read set up in cycle " + std::to_string(result.setup) + ", meant for " +
           std::to_string(first_cycle));
    }
    if (result.error || result.data != 0) {
      fail(what + ": " + stat_name(addr) + " reads " + hex(result.data) +
           (result.error ? " with PSLVERR" : "") + " in the first cycle after the reset");
    }
    if (env.checked_stat_reads() != checked + 1) {
      fail(what + ": the model did not fix the cleared value");
    }
  }

  void report(const std::string& name) const {
    std::printf("%s: W=%u, %llu accumulations, %llu candidates, %llu kept pairs 32 words apart, "
                "%llu readbacks, statistics reads %llu checked and %llu not fixed, "
                "%llu lane-sum reads at their exact cycle, "
                "drops %llu, rx gaps %llu, agc steps %llu, clip bursts %llu, "
                "HOLDOFF rewritten %llu and QUAL_LEVEL %llu times\n",
                name.c_str(), log_windows, static_cast<unsigned long long>(stats().accumulations()),
                static_cast<unsigned long long>(stats().candidates()),
                static_cast<unsigned long long>(stats().tight_pairs()),
                static_cast<unsigned long long>(readbacks),
                static_cast<unsigned long long>(env.checked_stat_reads()),
                static_cast<unsigned long long>(env.unchecked_stat_reads()),
                static_cast<unsigned long long>(edge_reads),
                static_cast<unsigned long long>(source.drops),
                static_cast<unsigned long long>(source.rx_gaps),
                static_cast<unsigned long long>(source.agc_steps),
                static_cast<unsigned long long>(source.clip_bursts),
                static_cast<unsigned long long>(holdoff_rewrites),
                static_cast<unsigned long long>(level_rewrites));
    std::fflush(stdout);
  }

  uint64_t readbacks = 0;
  uint64_t edge_reads = 0;
  uint32_t quiet_from = UINT32_MAX;
};

unsigned log_windows_option(Bench& bench, unsigned fallback) {
  const uint64_t value = bench.env.options.number("log_windows", fallback);
  if (value < 12 || value > 16) fail("+log_windows must be 12..16");
  return static_cast<unsigned>(value);
}

void random_qual_level(StatsRun& run) {
  run.qual_level = run.random_level();
  run.qual_level_bound = run.qual_level;
}

}  // namespace

void test_stats_basic(Bench& bench) {
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  run.holdoff = 0;
  run.configure();
  const uint64_t written = run.enter_track();

  // Every word is qualified, so the schedule alone gives n_last, C, J and CL
  const uint64_t first = written + 3;
  const uint64_t last_word = last_window_from_seed(first, run.windows_wanted());
  const auto [edge_addr, edge_value] = run.finish_accumulation(last_word);
  const std::vector<uint32_t> values = run.read_back("end of the accumulation");
  run.report("stats_basic");
  if (run.stats().tight_pairs() == 0) {
    fail("no two kept windows at the minimum spacing of 32 words");
  }
  if (edge_value != values[edge_addr]) {
    fail(stat_name(edge_addr) + " reads " + hex(edge_value) + " in cycle n_last + 8 and " +
         hex(values[edge_addr]) + " once settled, so word n_last was not in it from n_last + 8");
  }

  const uint64_t words = last_word - first + 1;
  const uint32_t count = static_cast<uint32_t>(std::min<uint64_t>(words, tic::kLaneSumWords));
  const uint32_t blocks = std::min(count, tic::kConcWords) / tic::kConcBlockWords;
  if (values[tic::kStatCount] != count || values[tic::kStatConcBlocks] != blocks ||
      values[tic::kStatClip] != 0) {
    fail("C, J and CL read " + std::to_string(values[tic::kStatCount]) + ", " +
         std::to_string(values[tic::kStatConcBlocks]) + " and " +
         std::to_string(values[tic::kStatClip]) + ", the schedule from the LFSR seed gives " +
         std::to_string(count) + ", " + std::to_string(blocks) + " and 0");
  }
}

// An AGC strobe a few cycles before a soft reset in TRACK, with a hold-off
// long enough to cover the first candidates of the new accumulation and a
// receive hold-off too short to hide it
void agc_before_soft_reset(StatsRun& run) {
  Env& env = run.env;
  run.source.disturb = false;
  const uint32_t agc = static_cast<uint32_t>(env.uniform(150, 600));
  const uint32_t rx = static_cast<uint32_t>(env.uniform(0, 8));
  run.holdoff = (rx << TIC_HOLDOFF_RX_LSB) | (agc << TIC_HOLDOFF_AGC_LSB);
  run.host.write(TIC_REG_HOLDOFF, run.holdoff);
  env.step(700);

  // The CMD write is set up in cycle t and acts at the end of t+2
  const uint64_t setup = env.cycle() + 4;
  run.source.agc_at = setup + 2 - env.uniform(0, 4);
  run.apb.start_at = setup;
  run.apb.gap_max = 0;
  const ApbResult soft = run.host.command(TIC_CMD_SOFT_RESET);
  run.apb.gap_max = 3;
  if (soft.done != setup + 1) fail("soft reset completed in an unexpected cycle");
  run.read_after_reset(soft.done + 1, "soft reset behind an AGC strobe");
  if (!run.stats().collecting()) fail("no accumulation after the soft reset in TRACK");
}

// rst_n with AGC strobes in its low cycles, the last one included. The
// strobes must be ignored, so the first words after the reset are good as
// soon as HOLDOFF is zero and the receive window opens.
void agc_in_reset(StatsRun& run) {
  Env& env = run.env;
  run.source.disturb = false;
  run.source.radio_on = false;
  const uint64_t first = env.cycle() + env.uniform(1, 20);
  const uint64_t length = env.uniform(8, 16);
  env.schedule_reset(first, length);
  run.source.agc_at = first + length - 1;
  env.step(first + length - env.cycle());
  run.host.write(TIC_REG_HOLDOFF, 0);
  run.host.write(TIC_REG_UPDATE_CFG, run.log_windows);
  run.host.write(TIC_REG_QUAL_LEVEL, run.qual_level);
  run.holdoff = 0;
  run.source.radio_on = true;
  run.enter_track();
}

void test_stats_tdd(Bench& bench) {
  Env& env = bench.env;
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  const bool zero = env.options.number("holdoff", 1) == 0;
  const uint32_t agc = zero ? 0 : static_cast<uint32_t>(env.uniform(1, 600));
  const uint32_t rx = zero ? 0 : static_cast<uint32_t>(env.uniform(1, 600));
  run.holdoff = (rx << TIC_HOLDOFF_RX_LSB) | (agc << TIC_HOLDOFF_AGC_LSB);
  run.configure();
  run.source.rx_gap_rate = 1.0 / 4000;
  run.source.agc_rate = 1.0 / 3000;

  // +rewrite=1 changes HOLDOFF and QUAL_LEVEL during the accumulations, and
  // adds an AGC strobe behind a soft reset and strobes during rst_n
  run.rewrite = env.options.number("rewrite", 0) != 0;
  if (run.rewrite) run.source.agc_rate = 1.0 / 1500;

  run.enter_track();
  run.source.disturb = true;
  run.finish_accumulation();
  run.read_back("end of an accumulation with receive gaps and AGC steps");
  if (run.rewrite) {
    agc_before_soft_reset(run);
    run.source.disturb = true;
    run.finish_accumulation();
    run.read_back("end of an accumulation after an AGC strobe behind a soft reset");

    agc_in_reset(run);
    run.source.disturb = true;
    run.finish_accumulation();
    run.read_back("end of an accumulation after AGC strobes during rst_n");
  }
  run.report("stats_tdd");
  if (run.source.rx_gaps == 0 || run.source.agc_steps == 0) {
    fail("no receive gap or AGC step in the accumulation");
  }
  if (run.rewrite && (run.holdoff_rewrites == 0 || run.level_rewrites == 0)) {
    fail("HOLDOFF or QUAL_LEVEL was never rewritten during an accumulation");
  }
}

void test_stats_valid(Bench& bench) {
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  run.holdoff = 0;
  run.configure();
  run.source.drop_rate = 1.0 / 400;
  run.enter_track();
  run.source.disturb = true;
  run.finish_accumulation();
  run.read_back("end of an accumulation with adc_valid drops");
  run.report("stats_valid");
  if (run.source.drops == 0) fail("no adc_valid drop in the accumulation");
}

void test_stats_clip(Bench& bench) {
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  run.holdoff = 0;
  run.configure();
  run.source.clip_rate = 1.0 / 2500;
  run.enter_track();
  run.source.disturb = true;
  run.finish_accumulation();
  run.read_back("end of an accumulation with clipping bursts");
  run.report("stats_clip");
  if (run.stats().sums().clip == 0) fail("no kept window held a raw clip code");
}

void test_stats_reset(Bench& bench) {
  Env& env = bench.env;
  Apb& apb = bench.apb;
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  run.configure();

  for (int round = 0; round < 4; ++round) {
    if (run.env.model.mode() != TIC_MODE_TRACK) run.enter_track();
    run.run_until_windows(static_cast<uint32_t>(env.uniform(1, run.windows_wanted() / 2)));

    if (round % 2 == 0) {
      // Soft reset in TRACK: a new accumulation from the cycle it acts
      apb.gap_max = 0;
      const ApbResult soft = bench.host.command(TIC_CMD_SOFT_RESET);
      apb.gap_max = 3;
      run.read_after_reset(soft.done + 1, "soft reset in TRACK");
      if (!run.stats().collecting()) fail("no accumulation after a soft reset in TRACK");
    } else {
      // rst_n: everything back to reset values, FREEZE included
      const uint64_t first = env.cycle() + env.uniform(1, 30);
      const uint64_t length = env.uniform(8, 16);
      env.schedule_reset(first, length);
      run.read_after_reset(first + length, "rst_n");
      if ((bench.host.status() & kModeMask) != TIC_MODE_FREEZE) {
        fail("mode in force is not FREEZE after rst_n");
      }
      run.configure();
    }
  }

  if (run.env.model.mode() != TIC_MODE_TRACK) run.enter_track();
  run.finish_accumulation();
  run.read_back("end of a full accumulation after the resets");
  run.report("stats_reset");
}

// The receive window opens only for the four words n-1 to n+2 of every
// candidate n, so an accumulation counts two qualified words per window and
// completes with (2N - 1)/64 concentration blocks, fewer than the 1024 that
// the concentration test needs. A tone 101 kHz above fs/16, which fires
// that test in a full accumulation (loop_freeze near_fs16), must then leave
// the offset loop to the offset test alone.
void test_stats_conc_short(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  LoopRun run(bench);
  run.source.frequency = 1.0 / 16.0 + 101e3 / 5.76e9;
  run.source.amplitude = 0.25 * 2047.0;
  const int gate = env.add_driver([](Env& driven) {
    const tic::Statistics& stats = driven.model.statistics();
    const uint64_t next = stats.next_candidate();
    const uint64_t now = driven.cycle();
    driven.in.rx_window = stats.collecting() && now + 1 >= next && now <= next + 2;
  });
  host.write(TIC_REG_HOLDOFF, 0);
  run.start(paired_set(env, {{512, 512, 512}}));

  const uint64_t count = env.options.number("updates", 2);
  uint32_t offset_learned = 0;
  for (uint64_t i = 1; i <= count; ++i) {
    const std::string what = "update " + std::to_string(i);
    const uint64_t n_last = run.run_to_last_window();
    env.step(n_last + tic::kWindowDelay + 1 - env.cycle());

    // Every read here is compared with the model, and the counts follow
    // from the gate alone
    const uint32_t windows = host.read(TIC_REG_WINDOW_COUNT);
    const uint32_t words = host.read(TIC_REG_STAT_COUNT);
    const uint32_t blocks = host.read(TIC_REG_STAT_CONC_BLOCKS);
    host.read(TIC_REG_STAT_CONC_SUM);
    host.read(TIC_REG_STAT_CONC_SQ_LOW);
    host.read(TIC_REG_STAT_CONC_SQ_HIGH);
    std::array<int64_t, tic::kLanes> lane_sums{};
    int64_t total = 0;
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      lane_sums[lane] = static_cast<int32_t>(host.read(TIC_REG_STAT_M(lane)));
      total += lane_sums[lane];
    }
    // Word n_last + 1 of the last window is not in the lane sums
    const uint32_t wanted = 1u << run.log_windows;
    const uint32_t gated = 2 * wanted - 1;
    if (windows != wanted || words != gated || blocks != gated / tic::kConcBlockWords) {
      fail(what + ": WINDOW_COUNT, C and J read " + std::to_string(windows) + ", " +
           std::to_string(words) + " and " + std::to_string(blocks) + ", the gate gives " +
           std::to_string(wanted) + ", " + std::to_string(gated) + " and " +
           std::to_string(gated / tic::kConcBlockWords));
    }

    // With J < 1024 only the offset test may freeze the offset loop
    tic::StatSums read_back;
    read_back.count = words;
    for (int lane = 0; lane < tic::kLanes; ++lane) read_back.lane_sum[lane] = lane_sums[lane];
    const bool offset_test = tic::offset_test(read_back, run.active.offset);
    run.finish_update();
    const std::array<uint32_t, tic::kLoops> health = run.check_update(what);
    const uint32_t reason = field(health[0], TIC_HEALTH_REASON_LSB, 4);
    const uint32_t expected = offset_test ? tic::kReasonOffsetTone : tic::kReasonLearned;
    if (reason != expected) {
      fail(what + ": the offset loop shows REASON " + std::to_string(reason) + " with J = " +
           std::to_string(blocks) + ", the offset test " + (offset_test ? "firing" : "silent") +
           ", expected " + std::to_string(expected));
    }
    if (reason == tic::kReasonLearned) ++offset_learned;
  }
  env.remove(gate);
  if (offset_learned == 0) {
    fail("the offset loop never learned, so no update showed the concentration test silent");
  }
  run.report("stats_conc_short");
}

void test_stats_modes(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  StatsRun run(bench);
  run.log_windows = log_windows_option(bench, 12);
  random_qual_level(run);
  run.configure();

  for (int round = 0; round < 5; ++round) {
    run.enter_track();
    run.run_until_windows(static_cast<uint32_t>(env.uniform(1, run.windows_wanted() * 3 / 4)));

    // Leave TRACK at the end of cycle m, placed on a candidate, next to one
    // or half-way between two. Windows at candidates up to m still count.
    const uint64_t candidate = run.stats().last_candidate();
    while (run.stats().last_candidate() == candidate) env.step();
    const uint64_t next = run.stats().next_candidate();
    const uint64_t between = (run.stats().last_candidate() + next) / 2;
    const uint64_t choices[] = {next - 1, next, next + 1, between};
    const uint64_t last_word = choices[env.uniform(0, 3)];
    if (env.cycle() + 2 > last_word - 2) fail("test too late to place the mode change");
    bench.apb.start_at = last_word - 2;
    const unsigned away = kModesAway[env.uniform(0, 2)];
    const ApbResult leave = host.set_mode(away);
    if (leave.done + 1 != last_word) fail("TRACK was not left at the end of the planned cycle");
    if (run.stats().collecting()) fail("accumulation still in progress outside TRACK");

    // Word m reaches the lane sums exactly in cycle m + 8: a read in m + 7
    // must miss it and one in m + 8 must show the value that then holds
    const bool before = round % 2 == 1;
    const uint32_t edge_addr = run.lane_sum_address(before || env.chance(0.3));
    const uint32_t edge_value = run.lane_sum_read_at(
        last_word + tic::kLaneSumDelay - (before ? 1 : 0), edge_addr, "TRACK left");
    const bool word_taken = run.stats().lane_sums_word() == last_word;

    // The sums hold once the last words have settled
    const uint64_t settled = last_word + tic::kWindowDelay + 1;
    if (env.cycle() < settled) env.step(settled - env.cycle());
    const uint64_t checked = env.checked_stat_reads();
    const std::vector<uint32_t> addresses = stat_addresses();
    host.read(TIC_REG_WINDOW_COUNT);
    host.read(addresses[env.uniform(1, addresses.size() - 1)]);
    const uint32_t held = host.read(edge_addr);
    if (env.checked_stat_reads() != checked + 3) {
      fail("the model did not fix the statistics after leaving TRACK");
    }
    const uint32_t want = before && word_taken ? held - 1 : held;
    if (edge_value != want) {
      fail(stat_name(edge_addr) + " reads " + hex(edge_value) + " in cycle m + " +
           (before ? "7" : "8") + " of the last word m = " + std::to_string(last_word) +
           " and " + hex(held) + " once it holds, expected " + hex(want));
    }

    // Outside TRACK: new coefficients, a soft reset whose clear is exact,
    // reads of the sums that hold
    if (away == TIC_MODE_FOREGROUND && env.chance(0.7)) {
      tic::CoefSet set;
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        set.offset[lane] = static_cast<int32_t>(env.uniform_signed(-2048, 2047));
        set.gain[lane] = static_cast<int32_t>(env.uniform_signed(-1966, 1966));
      }
      host.load_shadow(set);
      host.command(TIC_CMD_COMMIT);
    }
    if (env.chance(0.4)) {
      bench.apb.gap_max = 0;
      const ApbResult soft = host.command(TIC_CMD_SOFT_RESET);
      bench.apb.gap_max = 3;
      run.read_after_reset(soft.done + 1, "soft reset outside TRACK");
    }
    const uint64_t away_until = env.cycle() + env.uniform(100, 20'000);
    while (env.cycle() < away_until) {
      env.step();
      run.poke();
    }
    if (env.chance(0.5)) run.source.retune();
  }

  run.enter_track();
  run.finish_accumulation();
  run.read_back("end of a full accumulation after leaving and re-entering TRACK");
  run.report("stats_modes");
}

}  // namespace tb
