// Correction path tests
#include <algorithm>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_check.h"
#include "tb_tracker.h"
#include "tic_regs.h"

namespace tb {

namespace {

// Idle traffic with the occasional readback, so the bus is never quiet for long
void run_traffic(Tracker& tracker, uint64_t cycles) {
  Env& env = tracker.env;
  const uint64_t end = env.cycle() + cycles;
  tracker.settle();
  while (env.cycle() < end) {
    if (env.chance(0.3)) {
      const auto kind = static_cast<tic::CoefKind>(env.uniform(0, 2));
      const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
      const bool active = env.chance(0.5);
      const uint32_t want =
          static_cast<uint32_t>(coef_value(active ? tracker.active : tracker.shadow, kind, lane));
      tracker.host.expect_read(coef_addr(active, kind, lane), want, "coefficient readback");
    }
    env.step(std::min<uint64_t>(end - std::min(end, env.cycle()), env.uniform(1, 400)));
  }
}

// Drives one word in the cycle given, with invalid or zero words around it
class WordProbe {
 public:
  WordProbe(Env& env, uint64_t at, const Word& word, bool valid_background)
      : env_(env), at_(at), word_(word), background_(valid_background) {
    id_ = env_.add_driver([this](Env& e) {
      e.in.adc_valid = background_ || e.cycle() == at_;
      e.in.adc = e.cycle() == at_ ? word_ : Word{};
    });
  }
  ~WordProbe() { env_.remove(id_); }

 private:
  Env& env_;
  uint64_t at_;
  Word word_;
  bool background_;
  int id_;
};

// Latency from a single valid word among invalid ones
void valid_latency(Tracker& tracker, const std::string& where) {
  Env& env = tracker.env;
  tracker.bench.adc.enabled = false;
  Word word{};
  for (int32_t& x : word) x = static_cast<int32_t>(env.uniform_signed(kSampleMin, kSampleMax));
  const uint64_t start = env.cycle();
  const uint64_t at = start + 10;
  WordProbe probe(env, at, word, false);
  std::vector<uint64_t> valid_cycles;
  while (env.cycle() < at + 16) {
    env.step();
    const Cycle& now = env.last();
    if (now.number >= start + kLatency && now.seen.out_valid) valid_cycles.push_back(now.number);
  }
  if (valid_cycles.size() != 1 || valid_cycles[0] != at + kLatency) {
    const std::string first = valid_cycles.empty() ? "none" : std::to_string(valid_cycles[0]);
    fail(where + ": valid word in cycle " + std::to_string(at) + " gave " +
         std::to_string(valid_cycles.size()) + " valid output words, first in cycle " + first);
  }
  tracker.bench.adc.enabled = true;
}

// Latency from an impulse on lane 8 among zero words, whose differentiator
// reach stays inside its own word and the next one
void impulse_latency(Tracker& tracker, const std::string& where) {
  Env& env = tracker.env;
  tracker.bench.adc.enabled = false;
  Word word{};
  word[8] = env.chance(0.5) ? 1500 : -1500;
  const uint64_t at = env.cycle() + 12;
  WordProbe probe(env, at, word, true);
  env.step(at + 1 - env.cycle());
  const Word steady = env.last().seen.out;
  uint64_t first_change = 0;
  while (env.cycle() < at + 12) {
    env.step();
    if (first_change == 0 && env.last().seen.out != steady) first_change = env.last().number;
  }
  if (first_change != at + kLatency) {
    fail(where + ": impulse in cycle " + std::to_string(at) +
         " first changed the output in cycle " +
         (first_change ? std::to_string(first_change) : std::string("never")));
  }
  tracker.bench.adc.enabled = true;
}

}  // namespace

void test_random_coef(Bench& bench) {
  Env& env = bench.env;
  Tracker tracker(bench);
  const uint64_t end = env.cycle() + bench.cycles(250'000);

  tracker.set_mode(TIC_MODE_FOREGROUND);
  int commits = 0;
  while (env.cycle() < end) {
    const tic::CoefSet set = env.chance(0.5) ? tracker.specified_set() : bench.host.random_set();
    if (env.chance(0.2)) {
      tracker.load_some(set, 0.3);
    } else {
      tracker.load(set);
    }
    tracker.commit();
    ++commits;
    run_traffic(tracker, env.uniform(200, 12'000));
  }
  tracker.check_bank("bank at the end");
  if (commits < 2 || tracker.ref.checked() + 1000 < bench.cycles(250'000)) {
    fail("only " + std::to_string(commits) + " commits and " +
         std::to_string(tracker.ref.checked()) + " independently checked words");
  }
}

void test_latency_modes(Bench& bench) {
  Env& env = bench.env;
  Tracker tracker(bench);
  bench.adc.profile.drop = 0.05;

  tracker.set_mode(TIC_MODE_FOREGROUND);
  tracker.load(bench.host.random_set());
  tracker.commit();
  env.step(10);

  // Every mode, from every other mode
  for (int round = 0; round < 3; ++round) {
    std::vector<unsigned> order(std::begin(kModes), std::end(kModes));
    std::shuffle(order.begin(), order.end(), env.rng);
    for (const unsigned mode : order) {
      tracker.set_mode(mode);
      env.step(env.uniform(0, 20));
      valid_latency(tracker, mode_name(mode));
      impulse_latency(tracker, mode_name(mode));
      if (mode == TIC_MODE_FOREGROUND) {
        tracker.load(bench.host.random_set());
        tracker.commit();
      }
      run_traffic(tracker, env.uniform(100, 2000));
    }
  }

  // A valid word right at each mode change, among invalid words
  for (int trial = 0; trial < 48; ++trial) {
    const unsigned next = kModes[env.uniform(0, 3)];
    const int64_t offset = env.uniform_signed(-2, 3);
    bench.adc.enabled = false;
    bench.apb.start_at = env.cycle() + 8;
    const uint64_t done = bench.apb.start_at + 1;
    Word word{};
    for (int32_t& x : word) x = static_cast<int32_t>(env.uniform_signed(kSampleMin, kSampleMax));
    const uint64_t at = static_cast<uint64_t>(static_cast<int64_t>(done) + offset);
    {
      const uint64_t start = env.cycle();
      WordProbe probe(env, at, word, false);
      const ApbResult result = tracker.set_mode(next);
      if (result.done != done) fail("MODE_REQ write was held outside a commit window");
      while (env.cycle() <= at + kLatency + 2) env.step();
      for (unsigned age = 0; age < 16; ++age) {
        const Cycle& then = env.past(age);
        if (then.number < start + kLatency) break;
        if (then.seen.out_valid != (then.number == at + kLatency)) {
          fail("cycle " + std::to_string(then.number) + ": out_valid " +
               std::to_string(then.seen.out_valid) + " around a mode change to " + mode_name(next) +
               ", valid word in cycle " + std::to_string(at));
        }
      }
    }
    bench.adc.enabled = true;
    run_traffic(tracker, env.uniform(20, 300));
  }
  if (tracker.ref.checked() == 0 || tracker.bypass.checked() == 0) {
    fail("no output word checked independently");
  }
}

void test_commit_atomic(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Tracker tracker(bench);
  bench.adc.profile = AdcProfile{};
  bench.adc.profile.drop = 0.0;
  bench.adc.profile.gap = 0.0;
  bench.adc.profile.full_scale = 0.0;
  bench.adc.profile.tone = 0.0;
  bench.adc.profile.constant = 0.0;

  tracker.set_mode(TIC_MODE_FOREGROUND);
  tracker.load(tracker.specified_set());
  tracker.commit();
  env.step(20);

  for (int trial = 0; trial < 40; ++trial) {
    // The new set moves every lane's offset far enough to show on every lane
    const tic::CoefSet old_set = tracker.active;
    tic::CoefSet next = tracker.specified_set();
    for (int k = 0; k < tic::kLanes; ++k) {
      // Small gain steps keep the offset step visible in u for every input code
      next.offset[k] = old_set.offset[k] >= 0 ? old_set.offset[k] - 1500 : old_set.offset[k] + 1500;
      next.gain[k] = std::clamp(old_set.gain[k] + static_cast<int32_t>(env.uniform_signed(-30, 30)),
                                -2048, 2047);
    }
    tracker.load(next);

    const int variant = trial % 5;
    bench.apb.gap_max = 0;
    const ApbResult commit = tracker.commit();
    const uint64_t a = commit.done;
    ApbResult second;
    std::string what;
    switch (variant) {
      case 0: {
        // Shadow skew write right behind the commit
        const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
        const auto kind =
            env.chance(0.7) ? tic::kSkew : static_cast<tic::CoefKind>(env.uniform(0, 2));
        const int32_t value =
            static_cast<int32_t>(env.uniform_signed(coef_min(kind), coef_max(kind)));
        second = tracker.write_shadow(kind, lane, value);
        what = "shadow write";
        break;
      }
      case 1:
        second = host.command(0);
        what = "CMD write of zero";
        break;
      case 2:
        second = tracker.set_mode(TIC_MODE_FOREGROUND);
        what = "MODE_REQ write";
        break;
      default: {
        // Reads are not held and take their data one cycle before they complete: new offsets
        // from a+2, new skews from a+5. Two reads are three cycles apart, so the old skew in
        // a+4 gets a round of its own.
        const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
        const bool late = variant == 4;
        if (late) {
          host.expect_read(coef_addr(true, tic::kOffset, lane),
                           static_cast<uint32_t>(next.offset[lane]), "ACTIVE_OFFSET in cycle a+2");
          if (env.last().number != a + 3) fail("readback timing of the commit window went wrong");
        }
        bench.apb.start_at = late ? a + 4 : a + 3;
        host.expect_read(coef_addr(true, tic::kSkew, lane),
                         static_cast<uint32_t>(late ? next.skew[lane] : old_set.skew[lane]),
                         late ? "ACTIVE_SKEW in cycle a+5" : "ACTIVE_SKEW in cycle a+4");
        if (env.last().number != (late ? a + 6 : a + 5)) {
          fail("readback timing of the commit window went wrong");
        }
        break;
      }
    }
    bench.apb.gap_max = 3;
    if (variant < 3) {
      if (second.setup != a + 1 || second.done != a + 5) {
        fail(what + " set up in cycle " + std::to_string(second.setup) + " completed in cycle " +
             std::to_string(second.done) + ", expected " + std::to_string(a + 5) +
             " for a COMMIT in cycle " + std::to_string(a));
      }
    }

    // Both output words around the switch, lane by lane
    env.step(a + kLatency + 2 - std::min(env.cycle(), a + kLatency + 2));
    for (const uint64_t word_cycle : {a, a + 1}) {
      Word y{};
      bool valid = false;
      if (!tracker.ref.predicted(word_cycle, &y, &valid)) fail("switch words left the history");
      const Cycle& out =
          env.past(static_cast<unsigned>(env.last().number - (word_cycle + kLatency)));
      const tic::CoefSet& other = word_cycle == a ? next : old_set;
      const Cycle& input = env.past(static_cast<unsigned>(env.last().number - word_cycle));
      const LaneStage stage = gain_offset(input.in.adc, true, other);
      for (int k = 0; k < tic::kLanes; ++k) {
        if (out.seen.out[k] != y[k]) {
          fail("cycle " + std::to_string(out.number) + ": lane " + std::to_string(k) +
               " expected " + std::to_string(y[k]) + " seen " + std::to_string(out.seen.out[k]));
        }
        const int64_t u_other = stage.u[k];
        const int64_t u_used =
            gain_offset(input.in.adc, true, word_cycle == a ? old_set : next).u[k];
        if (u_other == u_used) fail("commit vector does not separate the two sets on every lane");
      }
    }

    tracker.check_bank("bank after a commit with a held transfer");
    run_traffic(tracker, env.uniform(50, 500));
  }
}

void test_saturation(Bench& bench) {
  Env& env = bench.env;
  Tracker tracker(bench);
  bench.adc.profile.full_scale = 3.0;
  bench.adc.profile.tone = 1.0;
  bench.adc.profile.random = 0.5;
  bench.adc.profile.constant = 0.5;
  bench.adc.profile.segment_max = 512;

  uint64_t top = 0;
  uint64_t bottom = 0;
  const int monitor = env.add_monitor([&](Env& e) {
    const Cycle& now = e.last();
    if (!now.seen.out_valid) return;
    for (const int32_t y : now.seen.out) {
      top += y == kOutMax;
      bottom += y == kOutMin;
    }
  });

  tracker.set_mode(TIC_MODE_FOREGROUND);
  const uint64_t end = env.cycle() + bench.cycles(60'000);
  while (env.cycle() < end) {
    tic::CoefSet set;
    for (int k = 0; k < tic::kLanes; ++k) {
      set.gain[k] = static_cast<int32_t>(env.uniform_signed(1966, 2047));
      if (env.chance(0.2)) set.gain[k] = static_cast<int32_t>(env.uniform_signed(-2048, -1966));
      set.offset[k] = env.chance(0.5) ? -4096 : 4095;
      set.skew[k] = static_cast<int32_t>(env.uniform_signed(-2048, 2047));
    }
    tracker.load(set);
    tracker.commit();
    run_traffic(tracker, env.uniform(1000, 6000));
  }
  env.remove(monitor);
  if (top == 0 || bottom == 0 || tracker.ref.saturated() == 0) {
    fail("saturation not reached at both ends (" + std::to_string(top) + " at 8191, " +
         std::to_string(bottom) + " at -8192)");
  }
}

void test_valid_gaps(Bench& bench) {
  Env& env = bench.env;
  Tracker tracker(bench);
  bench.adc.profile.drop = 0.15;
  bench.adc.profile.gap = 0.002;
  bench.adc.profile.gap_max = 1500;

  tracker.set_mode(TIC_MODE_FOREGROUND);
  const uint64_t end = env.cycle() + bench.cycles(80'000);
  while (env.cycle() < end) {
    tracker.load(tracker.specified_set());
    tracker.commit();
    if (env.chance(0.3)) tracker.set_mode(kModes[env.uniform(0, 3)]);
    run_traffic(tracker, env.uniform(2000, 10'000));
    if (tracker.mode != TIC_MODE_FOREGROUND) tracker.set_mode(TIC_MODE_FOREGROUND);
  }
}

void test_rst_mid_traffic(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;
  Tracker tracker(bench);

  for (int round = 0; round < 6; ++round) {
    // Busy state: coefficients, configuration, mode, a pending interrupt
    tracker.set_mode(TIC_MODE_FOREGROUND);
    tracker.load(bench.host.random_set());
    tracker.commit();
    tracker.load_some(bench.host.random_set(), 0.5);
    host.write(TIC_REG_IRQ_ENABLE, TIC_IRQ_RESTORE_ERROR);
    tracker.restore(false);
    for (const Register& reg : control_registers()) {
      if (reg.access == Access::kReadWrite && reg.addr != TIC_REG_MODE_REQ &&
          reg.addr != TIC_REG_UPDATE_CFG && reg.addr != TIC_REG_IRQ_ENABLE) {
        host.write(reg.addr, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)));
      }
    }
    tracker.set_mode(kModes[env.uniform(0, 3)]);
    env.step(60);
    if (!env.last().seen.irq) fail("irq not raised before the reset");

    // rst_n low in the middle of APB and data traffic
    const uint64_t first = env.cycle() + env.uniform(2, 40);
    const uint64_t length = env.uniform(8, 20);
    const uint64_t rise = first + length;
    env.schedule_reset(first, length);
    const int monitor = env.add_monitor([&](Env& e) {
      const Cycle& now = e.last();
      if (now.number <= first || now.number >= rise + kLatency) return;
      bool quiet = !now.seen.out_valid && !now.seen.irq;
      for (const int32_t y : now.seen.out) quiet = quiet && y == 0;
      if (!quiet)
        fail("cycle " + std::to_string(now.number) + ": output or irq active after reset");
    });

    // Writes only well before the reset, so every register must read its reset value after it
    bool straddled = false;
    while (env.cycle() < rise + 20) {
      const Register& reg = control_registers()[env.uniform(0, control_registers().size() - 1)];
      const bool write = reg.access == Access::kReadWrite && reg.addr != TIC_REG_UPDATE_CFG &&
                         reg.addr != TIC_REG_MODE_REQ && env.cycle() + 8 < first && env.chance(0.5);
      apb.gap_max = 2;
      const ApbResult result =
          write ? apb.write(reg.addr, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)))
                : apb.read(reg.addr);
      if (result.restarts > 0 || result.waited_reset) {
        straddled = true;
        if (result.setup != rise || result.done != rise + (write ? 1 : 2)) {
          fail("transfer restarted after reset set up in cycle " + std::to_string(result.setup) +
               " and completed in cycle " + std::to_string(result.done) +
               ", expected setup in the first cycle after reset " + std::to_string(rise));
        }
        if (result.error || result.data != reg.reset) {
          fail(std::string(reg.name) + " read in the first cycle after reset gave " +
               hex(result.data) + (result.error ? " with PSLVERR" : "") + ", reset value " +
               hex(reg.reset));
        }
      }
    }
    apb.gap_max = 3;
    env.remove(monitor);
    if (!straddled) fail("no APB transfer straddled the reset");
    tracker.after_reset();

    for (const Register& reg : control_registers()) {
      host.expect_read(reg.addr, reg.reset, std::string(reg.name) + " after reset");
    }
    tracker.check_bank("bank after reset");
  }
}

}  // namespace tb
