// Port-level bench for the model self-test
#ifndef TIC_SELFTEST_BENCH_H
#define TIC_SELFTEST_BENCH_H

#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <stdexcept>
#include <vector>

#include "tic_arith.h"
#include "tic_model.h"

namespace tic_selftest {

using tic::CoefSet;
using tic::kLanes;

struct Transfer {
  uint64_t done = 0;
  bool error = false;
  uint32_t rdata = 0;
};

class Bench {
 public:
  using Word = std::array<int32_t, kLanes>;

  std::function<Word(uint64_t)> stimulus = [](uint64_t) { return Word{}; };
  std::function<bool(uint64_t)> valid = [](uint64_t) { return true; };
  std::vector<tic::PortOut> log;
  std::vector<Word> inputs;  // as the lanes see them, zero when invalid
  tic::PortIn in;
  tic::Model model;

  uint64_t now() const { return model.cycle(); }

  tic::PortOut step() {
    in.adc_valid = in.rst_n && valid(now());
    in.adc = stimulus(now());
    const tic::PortOut out = model.eval(in);
    record(out);
    model.tick();
    return out;
  }

  void reset() {
    in = tic::PortIn{};
    for (int i = 0; i < 8; ++i) step();
    in.rst_n = true;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  Transfer access(bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
    in.psel = true;
    in.penable = false;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = write ? strobe : 0;
    step();
    in.penable = true;
    for (int wait = 0; wait < 200; ++wait) {
      const uint64_t cycle = now();
      const tic::PortOut out = step();
      if (out.pready) {
        in.psel = false;
        in.penable = false;
        return {cycle, out.pslverr, out.prdata};
      }
    }
    throw std::runtime_error("APB transfer never completed");
  }

  Transfer write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
    return access(true, addr, data, strobe);
  }
  Transfer read(uint32_t addr) { return access(false, addr, 0, 0); }

 private:
  void record(const tic::PortOut& out) {
    log.resize(now() + 1);
    inputs.resize(now() + 1);
    log[now()] = out;
    inputs[now()] = in.adc_valid ? in.adc : Word{};
  }
};

// Register offsets used by the tests
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kCmd = 0x00C;
constexpr uint32_t kModeReq = 0x004;

// Expected output words, computed sample by sample over the stream, with the
// coefficient set each input word must use
struct Schedule {
  std::function<CoefSet(uint64_t)> gain_set;  // offsets and gains per word
  std::function<CoefSet(uint64_t)> skew_set;  // skews per word
};

inline int32_t expected_lane(const Bench& bench, const Schedule& schedule,
                             uint64_t word, int lane) {
  auto u_at = [&](int64_t sample) {
    const uint64_t n = static_cast<uint64_t>(sample / kLanes);
    const int k = static_cast<int>(sample % kLanes);
    const CoefSet set = schedule.gain_set(n);
    return tic::gain_stage(bench.inputs.at(n)[k], set.offset[k], set.gain[k]);
  };
  const int64_t m = static_cast<int64_t>(word) * kLanes + lane;
  tic::DiffWindow window{};
  for (int i = 0; i < static_cast<int>(window.size()); ++i) {
    window[i] = tic::diff_input(u_at(m - tic::kDiffTaps + i));
  }
  return tic::skew_stage(u_at(m), tic::diff_output(window),
                         schedule.skew_set(word).skew[lane]);
}

inline bool outputs_match(const Bench& bench, const Schedule& schedule,
                          uint64_t from, uint64_t to) {
  bool exact = true;
  for (uint64_t word = from; word <= to; ++word) {
    for (int k = 0; k < kLanes; ++k) {
      const tic::PortOut& out = bench.log.at(word + 6);
      const bool word_valid = bench.valid(word);
      const int32_t want =
          word_valid ? expected_lane(bench, schedule, word, k) : 0;
      if (out.out_valid != word_valid || out.out[k] != want) {
        std::printf("  word %llu lane %d: got %d want %d\n",
                    static_cast<unsigned long long>(word), k,
                    out.out[k], want);
        exact = false;
      }
    }
  }
  return exact;
}

inline Bench::Word tone(uint64_t cycle) {
  Bench::Word word{};
  for (int k = 0; k < kLanes; ++k) {
    const double m = static_cast<double>(cycle * kLanes + k);
    word[k] = static_cast<int32_t>(std::lround(1500 * std::sin(0.37 * m)));
  }
  return word;
}

inline CoefSet test_set(int seed) {
  CoefSet set;
  for (int k = 0; k < kLanes; ++k) {
    set.offset[k] = (k * 613 + seed * 911) % 8192 - 4096;
    set.gain[k] = (k * 389 + seed * 577) % 4096 - 2048;
    set.skew[k] = (k * 251 + seed * 733) % 4096 - 2048;
  }
  return set;
}

inline void load_shadow(Bench& bench, const CoefSet& set) {
  for (int k = 0; k < kLanes; ++k) {
    bench.write(0x100 + 4 * k, static_cast<uint32_t>(set.offset[k]));
    bench.write(0x140 + 4 * k, static_cast<uint32_t>(set.gain[k]));
    bench.write(0x180 + 4 * k, static_cast<uint32_t>(set.skew[k]));
  }
}

}  // namespace tic_selftest

#endif  // TIC_SELFTEST_BENCH_H
