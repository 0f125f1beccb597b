// File-driven stream through a fixed coefficient set
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <iterator>
#include <sstream>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_check.h"
#include "tic_regs.h"

namespace tb {

tic::CoefSet read_coefficients(const std::string& path) {
  std::ifstream file(path);
  if (!file) fail("cannot open coefficient file " + path);
  std::vector<long long> values;
  std::string token;
  while (file >> token) {
    try {
      size_t used = 0;
      values.push_back(std::stoll(token, &used, 0));
      if (used != token.size()) throw std::invalid_argument(token);
    } catch (const std::exception&) {
      fail("coefficient file " + path + " holds a non-integer: " + token);
    }
  }
  if (values.size() != 3 * tic::kLanes) {
    fail("coefficient file " + path + " holds " + std::to_string(values.size()) +
         " integers, not 48");
  }

  tic::CoefSet set;
  int index = 0;
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane, ++index) {
      const long long value = values[index];
      if (value < coef_min(kind) || value > coef_max(kind)) {
        fail("coefficient " + std::to_string(index) + " = " + std::to_string(value) +
             " is outside its field");
      }
      set_coef(set, kind, lane, static_cast<int32_t>(value));
    }
  }
  return set;
}

namespace {

constexpr double kTwoPi = 6.283185307179586;

std::vector<Word> read_stimulus(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) fail("cannot open stimulus file " + path);
  const std::vector<unsigned char> bytes((std::istreambuf_iterator<char>(file)),
                                         std::istreambuf_iterator<char>());
  const size_t word_bytes = 2 * tic::kLanes;
  if (bytes.size() % word_bytes != 0) {
    fail("stimulus file " + path + " is not a whole number of 16-sample words");
  }

  std::vector<Word> words(bytes.size() / word_bytes);
  for (size_t n = 0; n < words.size(); ++n) {
    for (int k = 0; k < tic::kLanes; ++k) {
      const size_t at = n * word_bytes + 2 * k;
      const auto raw = static_cast<uint16_t>(bytes[at] | (bytes[at + 1] << 8));
      const int32_t x = static_cast<int16_t>(raw);
      if (x < kSampleMin || x > kSampleMax) {
        fail("stimulus sample " + std::to_string(n * tic::kLanes + k) + " = " + std::to_string(x) +
             " is not a 12-bit code");
      }
      words[n][k] = x;
    }
  }
  return words;
}

// Without files: a tone, a second tone near full scale and random words
std::vector<Word> make_stimulus(Env& env, uint64_t words) {
  std::vector<Word> stimulus(words);
  const double first = 0.37 * std::uniform_real_distribution<double>(0.05, 1.0)(env.rng);
  const double second = 0.49 * std::uniform_real_distribution<double>(0.05, 1.0)(env.rng);
  for (uint64_t n = 0; n < words; ++n) {
    for (int k = 0; k < tic::kLanes; ++k) {
      const double m = static_cast<double>(n * tic::kLanes + k);
      double x = 1200.0 * std::sin(kTwoPi * first * m) + 900.0 * std::sin(kTwoPi * second * m);
      if (n % 4096 >= 4000) x = static_cast<double>(env.uniform_signed(kSampleMin, kSampleMax));
      stimulus[n][k] =
          static_cast<int32_t>(std::clamp<double>(std::round(x), kSampleMin, kSampleMax));
    }
  }
  return stimulus;
}

void write_output(const std::string& path, const std::vector<Word>& words) {
  std::ofstream file(path, std::ios::binary);
  if (!file) fail("cannot create output file " + path);
  for (const Word& word : words) {
    for (const int32_t y : word) {
      const auto raw = static_cast<uint16_t>(static_cast<int16_t>(y));
      const char bytes[2] = {static_cast<char>(raw & 0xFF), static_cast<char>(raw >> 8)};
      file.write(bytes, 2);
    }
  }
  file.close();
  if (!file) fail("writing output file " + path + " failed");
}

}  // namespace

void test_stream(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;

  // Files when given, otherwise a set and a stimulus drawn from the seed
  tic::CoefSet set;
  if (env.options.has("coef")) {
    set = read_coefficients(env.options.text("coef"));
  } else {
    set = host.random_set();
  }
  const std::vector<Word> stimulus = env.options.has("stim")
                                         ? read_stimulus(env.options.text("stim"))
                                         : make_stimulus(env, bench.cycles(20'000));
  if (stimulus.empty()) fail("stimulus holds no word");

  // Quiet input while the host sets up
  bench.adc.enabled = false;
  env.in.adc_valid = false;
  env.in.adc = Word{};
  RefPath reference(env, tic::CoefSet{});

  host.set_mode(TIC_MODE_FOREGROUND);
  host.load_shadow(set);
  const ApbResult commit = host.command(TIC_CMD_COMMIT);
  reference.apply_from(commit.done + 1, set);
  host.expect_bank(true, set, "active bank after the commit");

  // Every word back to back, then a flush
  const uint64_t first = env.cycle();
  std::vector<Word> output;
  const int monitor = env.add_monitor([&](Env& e) {
    const Cycle& now = e.last();
    if (now.number < first + kLatency) return;
    if (now.number < first + kLatency + stimulus.size()) {
      if (!now.seen.out_valid) {
        fail("cycle " + std::to_string(now.number) + ": out_valid low for stream word " +
             std::to_string(now.number - first - kLatency));
      }
      output.push_back(now.seen.out);
    } else if (now.seen.out_valid) {
      fail("cycle " + std::to_string(now.number) + ": out_valid high after the stream");
    }
  });
  for (const Word& word : stimulus) {
    env.in.adc_valid = true;
    env.in.adc = word;
    env.step();
  }
  env.in.adc_valid = false;
  env.in.adc = Word{};
  env.step(kLatency + 2);
  env.remove(monitor);

  if (output.size() != stimulus.size()) {
    fail(std::to_string(output.size()) + " output words for " + std::to_string(stimulus.size()) +
         " input words");
  }
  if (reference.checked() < stimulus.size()) fail("reference path skipped stream words");
  if (env.options.has("out")) write_output(env.options.text("out"), output);
}

}  // namespace tb
