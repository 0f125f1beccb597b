// Convergence runs in TRACK on stimulus files of the converter model
#include <cstdio>
#include <fstream>
#include <functional>
#include <iterator>
#include <sstream>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "tb_loop.h"
#include "tb_tracker.h"

namespace tb {

namespace {

// One word of a track stimulus file: sixteen samples and a flags sample,
// each a little-endian int16
struct TrackWord {
  Word adc{};
  bool valid = false;
  bool rx_window = false;
  bool agc_step = false;
};

constexpr size_t kTrackWordBytes = 2 * (tic::kLanes + 1);
constexpr uint32_t kFlagValid = 1u << 0;
constexpr uint32_t kFlagRxWindow = 1u << 1;
constexpr uint32_t kFlagAgcStep = 1u << 2;

std::vector<TrackWord> read_track_stimulus(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) fail("cannot open stimulus file " + path);
  const std::vector<unsigned char> bytes((std::istreambuf_iterator<char>(file)),
                                         std::istreambuf_iterator<char>());
  if (bytes.empty() || bytes.size() % kTrackWordBytes != 0) {
    fail("stimulus file " + path + " is not a whole number of 17-sample words");
  }

  std::vector<TrackWord> words(bytes.size() / kTrackWordBytes);
  for (size_t n = 0; n < words.size(); ++n) {
    auto sample = [&](int index) {
      const size_t at = n * kTrackWordBytes + 2 * static_cast<size_t>(index);
      return static_cast<int32_t>(static_cast<int16_t>(bytes[at] | (bytes[at + 1] << 8)));
    };
    for (int k = 0; k < tic::kLanes; ++k) {
      const int32_t x = sample(k);
      if (x < kSampleMin || x > kSampleMax) {
        fail("stimulus word " + std::to_string(n) + " lane " + std::to_string(k) + " = " +
             std::to_string(x) + " is not a 12-bit code");
      }
      words[n].adc[k] = x;
    }
    const auto flags = static_cast<uint32_t>(sample(tic::kLanes));
    if (flags & ~(kFlagValid | kFlagRxWindow | kFlagAgcStep)) {
      fail("stimulus word " + std::to_string(n) + " has unknown flags " + hex(flags));
    }
    words[n].valid = flags & kFlagValid;
    words[n].rx_window = flags & kFlagRxWindow;
    words[n].agc_step = flags & kFlagAgcStep;
  }
  return words;
}

// Plays a stimulus file cyclically from its word 0, and a second file from
// the cycle after the commit of update `switch_after` on. Both files are
// indexed by the same position, so a signal periodic in both lengths stays
// continuous across the switch.
class FileSource {
 public:
  FileSource(Bench& bench, const LoopRun& run, std::vector<TrackWord> first)
      : env_(bench.env), run_(run), first_(std::move(first)) {
    bench.adc.enabled = false;
    id_ = env_.add_driver([this](Env&) { next(); });
  }
  ~FileSource() { env_.remove(id_); }
  FileSource(const FileSource&) = delete;
  FileSource& operator=(const FileSource&) = delete;

  void switch_after(uint32_t update, std::vector<TrackWord> second) {
    switch_update_ = update;
    second_ = std::move(second);
  }

  uint64_t position(uint64_t cycle) const { return cycle - start_; }
  uint64_t switched_at() const { return switched_at_; }
  bool switched() const { return switched_; }

 private:
  void next() {
    if (!started_) {
      start_ = env_.cycle();
      started_ = true;
    }
    const uint64_t position = env_.cycle() - start_;
    if (!switched_ && !second_.empty() && run_.engine().update_count() >= switch_update_) {
      switched_ = true;
      switched_at_ = position;
    }
    const std::vector<TrackWord>& words = switched_ ? second_ : first_;
    const TrackWord& word = words[position % words.size()];
    tic::PortIn& in = env_.in;
    in.adc_valid = word.valid;
    in.rx_window = word.rx_window;
    in.agc_step = word.agc_step;
    in.adc = word.adc;
  }

  Env& env_;
  const LoopRun& run_;
  std::vector<TrackWord> first_;
  std::vector<TrackWord> second_;
  uint32_t switch_update_ = 0;
  int id_ = 0;
  bool started_ = false;
  bool switched_ = false;
  uint64_t start_ = 0;
  uint64_t switched_at_ = 0;
};

// Output words from a given input word on, captured as the harness compares
// them. The first word is known only once its commit has been made, so
// `first` is asked every cycle until the record starts.
class Recorder {
 public:
  Recorder(Env& env, const FileSource& source, uint64_t words, std::function<uint64_t()> first)
      : env_(env), source_(source), words_(words), first_(std::move(first)) {
    id_ = env_.add_monitor([this](Env&) { take(); });
  }
  ~Recorder() { env_.remove(id_); }
  Recorder(const Recorder&) = delete;
  Recorder& operator=(const Recorder&) = delete;

  // Steps until the record is full
  void fill() {
    const uint64_t limit = env_.cycle() + words_ + 8 * kLatency + 400'000;
    while (record.size() < words_) {
      if (env_.cycle() > limit) fail(at(env_) + "the record did not fill");
      env_.step();
    }
  }

  void write(const std::string& path) const {
    std::ofstream out(path, std::ios::binary);
    if (!out) fail("cannot create output file " + path);
    for (const Word& word : record) {
      for (const int32_t y : word) {
        const auto raw = static_cast<uint16_t>(static_cast<int16_t>(y));
        const char bytes[2] = {static_cast<char>(raw & 0xFF), static_cast<char>(raw >> 8)};
        out.write(bytes, 2);
      }
    }
    out.close();
    if (!out) fail("writing the record " + path + " failed");
  }

  std::vector<Word> record;
  uint64_t first_position = 0;

 private:
  void take() {
    if (record.size() >= words_) return;
    const Cycle& now = env_.last();
    const uint64_t first = first_();
    if (first == kNotYet || now.number < first + kLatency) return;
    if (!now.seen.out_valid) {
      fail(at(env_) + "out_valid low in record word " + std::to_string(record.size()));
    }
    if (record.empty()) first_position = source_.position(now.number - kLatency);
    record.push_back(now.seen.out);
  }

  Env& env_;
  const FileSource& source_;
  uint64_t words_;
  std::function<uint64_t()> first_;
  int id_ = 0;

 public:
  static constexpr uint64_t kNotYet = UINT64_MAX;
};

// Register writes of the form ADDR:VALUE,ADDR:VALUE
std::vector<std::pair<uint32_t, uint32_t>> register_writes(const std::string& text) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    if (item.empty()) continue;
    const size_t colon = item.find(':');
    try {
      if (colon == std::string::npos) throw std::invalid_argument(item);
      writes.emplace_back(static_cast<uint32_t>(std::stoul(item.substr(0, colon), nullptr, 0)),
                          static_cast<uint32_t>(std::stoul(item.substr(colon + 1), nullptr, 0)));
    } catch (const std::exception&) {
      fail("+regs item '" + item + "' is not ADDR:VALUE");
    }
  }
  return writes;
}

std::string set_text(const tic::CoefSet& set) {
  std::string text;
  for (const tic::CoefKind kind : kLoopKinds) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      text += (text.empty() ? "" : " ") + std::to_string(coef_value(set, kind, lane));
    }
  }
  return text;
}

std::ofstream open_output(const std::string& path) {
  std::ofstream file(path, std::ios::binary);
  if (!file) fail("cannot create output file " + path);
  return file;
}

// SNAPSHOT, rst_n and RESTORE, a record from the restore's commit on, and a
// few updates in TRACK from the final gears
void power_cycle(LoopRun& run, const FileSource& source,
                 const std::function<void(const std::string&)>& note) {
  Env& env = run.env;
  Host& host = run.host;
  const Options& options = env.options;

  const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
  wait_snap_valid(env, host, snapshot.done);
  const tic::CoefSet saved = host.read_bank(true);
  const uint32_t crc = host.read(TIC_REG_SNAP_CRC);
  if (!same_set(saved, run.active)) fail(at(env) + "snapshot differs from the last commit");
  if (crc != crc_bitserial(saved)) {
    fail(at(env) + "SNAP_CRC " + hex(crc) + " is not the CRC of the bank");
  }
  note("snapshot crc " + std::to_string(crc) + " coef " + set_text(saved));

  env.reset(env.uniform(8, 16));
  run.forget_all();
  host.write(TIC_REG_UPDATE_CFG, run.update_cfg());
  host.set_mode(TIC_MODE_FOREGROUND);
  host.load_shadow(saved);
  host.write(TIC_REG_RESTORE_CRC, crc);
  const ApbResult restore = host.command(TIC_CMD_RESTORE);

  // Output words from cycle a+55 use the restored set, so input words from a+49
  const uint64_t first = restore.done + 49;
  Recorder recorder(env, source, options.number("record", 0), [first]() { return first; });
  recorder.fill();
  host.expect_bank(true, saved, "active bank after the restore");
  note("restore record " + std::to_string(recorder.first_position) + " words " +
       std::to_string(recorder.record.size()));
  if (options.has("out2")) recorder.write(options.text("out2"));

  run.restored = true;
  run.active = saved;
  host.set_mode(TIC_MODE_TRACK);
  const uint64_t more = options.number("more_updates", 4);
  for (uint64_t i = 1; i <= more; ++i) {
    const std::string what = "update " + std::to_string(i) + " after the restore";
    run.update(what);
    std::string line = "restored " + std::to_string(i) + " reason";
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      line += " " + std::to_string(field(run.engine().health(loop), TIC_HEALTH_REASON_LSB, 4));
    }
    line += " step";
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      line += " " + std::to_string(field(run.engine().health(loop), TIC_HEALTH_LAST_STEP_LSB, 16));
    }
    line += " gear " + std::to_string(host.read(TIC_REG_GEAR)) + " coef " + set_text(run.active);
    note(line);
  }
}

}  // namespace

// A start set loaded in FOREGROUND, then N updates in TRACK on the stimulus
// file, checked against the model after each. The log lists every update
// and the committed set, and the record holds the output words from the
// first input word corrected with the last committed set.
void test_track(Bench& bench) {
  Env& env = bench.env;
  const Options& options = env.options;
  if (!options.has("stim")) fail("plusarg +stim=<file> is required");
  const uint32_t updates = static_cast<uint32_t>(options.number("updates", 40));
  const uint64_t record_words = options.number("record", 0);
  if (updates == 0) fail("+updates must be at least 1");

  LoopRun run(bench);
  run.log_windows = static_cast<uint32_t>(options.number("log_windows", 12));
  run.loop_enable = static_cast<uint32_t>(options.number("loop_enable", 7));
  run.source.enabled = false;
  FileSource source(bench, run, read_track_stimulus(options.text("stim")));
  if (options.has("stim2")) {
    const uint64_t after = options.number("switch_after", updates / 2);
    if (after < 1 || after > updates) fail("+switch_after must lie in 1..updates");
    source.switch_after(static_cast<uint32_t>(after), read_track_stimulus(options.text("stim2")));
  }
  const tic::CoefSet start =
      options.has("start") ? read_coefficients(options.text("start")) : tic::CoefSet{};

  std::ofstream log;
  if (options.has("log")) log = open_output(options.text("log"));
  const std::function<void(const std::string&)> note = [&](const std::string& line) {
    if (log.is_open()) log << line << '\n';
  };

  // Register fields a case needs, written before the start set goes in
  if (options.has("regs")) {
    for (const auto& [addr, value] : register_writes(options.text("regs"))) {
      bench.host.write(addr, value);
    }
  }
  run.start(start);
  note("start " + std::to_string(source.position(env.cycle())) + " coef " + set_text(start));

  // The record starts with the first input word corrected with the last set
  Recorder recorder(env, source, record_words, [&run, updates]() {
    return run.engine().update_count() >= updates ? run.engine().commit_cycle() + 1
                                                  : Recorder::kNotYet;
  });

  for (uint32_t i = 1; i <= updates; ++i) {
    const uint64_t n_last = run.run_to_last_window();
    const uint64_t first = run.stats().first_candidate();
    run.read_during_update(n_last + tic::kLoopCommitDelay);
    run.finish_update();
    const uint64_t commit = run.engine().commit_cycle();
    const auto health = run.check_update("update " + std::to_string(i));

    std::string line = "update " + std::to_string(i) + " first " +
                       std::to_string(source.position(first)) + " last " +
                       std::to_string(source.position(n_last)) + " commit " +
                       std::to_string(source.position(commit)) + " reason";
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      line += " " + std::to_string(field(health[loop], TIC_HEALTH_REASON_LSB, 4));
    }
    line += " step";
    for (int loop = 0; loop < tic::kLoops; ++loop) {
      line += " " + std::to_string(field(health[loop], TIC_HEALTH_LAST_STEP_LSB, 16));
    }
    line += " gear " + std::to_string(run.engine().gear());
    line += " coef " + set_text(run.active);
    note(line);
  }

  // The record, then the set it was corrected with
  recorder.fill();
  if (run.engine().update_count() != updates) {
    fail(at(env) + "a later update committed in the record");
  }
  bench.host.expect_bank(true, run.active, "active bank after the record");
  if (source.switched()) note("switch " + std::to_string(source.switched_at()));
  note("record " + std::to_string(recorder.first_position) + " words " +
       std::to_string(recorder.record.size()));
  if (options.has("out")) recorder.write(options.text("out"));
  if (options.has("coef_out")) {
    std::ofstream coef = open_output(options.text("coef_out"));
    coef << set_text(run.active) << '\n';
    coef.close();
    if (!coef) fail("writing the committed set failed");
  }
  if (options.number("power_cycle", 0)) power_cycle(run, source, note);
  if (log.is_open()) {
    log.close();
    if (!log) fail("writing the update log failed");
  }
  run.report("track");
}

}  // namespace tb
