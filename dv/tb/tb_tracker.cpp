#include "tb_tracker.h"

#include "tic_regs.h"

namespace tb {

namespace {

// Restore timing after the RESTORE write completes
constexpr uint64_t kRestoreDecide = 49;
constexpr uint64_t kRestoreWindowEnd = 52;
constexpr uint64_t kCommitWindowEnd = 4;

}  // namespace

const unsigned kModes[4] = {TIC_MODE_FREEZE, TIC_MODE_TRACK, TIC_MODE_BYPASS, TIC_MODE_FOREGROUND};

const char* mode_name(unsigned mode) {
  static const char* const names[] = {"FREEZE", "TRACK", "BYPASS", "FOREGROUND"};
  return names[mode & 3u];
}

// A STATUS read shows the register as it was in the cycle before it completes
void wait_snap_valid(Env& env, Host& host, uint64_t snapshot_done) {
  for (;;) {
    if (host.status() & TIC_STATUS_SNAP_VALID) return;
    if (env.last().number - 1 >= snapshot_done + 52) {
      fail("cycle " + std::to_string(env.last().number) +
           ": SNAP_VALID still low after a SNAPSHOT in cycle " + std::to_string(snapshot_done));
    }
  }
}

Tracker::Tracker(Bench& bench_in)
    : bench(bench_in),
      env(bench_in.env),
      host(bench_in.host),
      ref(bench_in.env, tic::CoefSet{}),
      bypass(bench_in.env),
      mode(TIC_MODE_FREEZE) {}

void Tracker::correct_from(uint64_t input_cycle) {
  ref.apply_from(input_cycle, mode == TIC_MODE_BYPASS ? tic::CoefSet{} : active);
}

void Tracker::check_held(const ApbResult& result, const std::string& what) const {
  if (result.done <= busy_until) {
    fail("cycle " + std::to_string(result.done) + ": " + what +
         " completed while a commit window or restore check was in flight (until cycle " +
         std::to_string(busy_until) + ")");
  }
}

ApbResult Tracker::set_mode(unsigned next) {
  const ApbResult result = request_mode(next);
  const uint32_t status = host.status();
  if ((status & TIC_STATUS_MODE_MASK) != next) {
    fail("cycle " + std::to_string(env.last().number) + ": STATUS.MODE reads " +
         std::to_string(status & TIC_STATUS_MODE_MASK) +
         " after MODE_REQ = " + std::to_string(next));
  }
  return result;
}

ApbResult Tracker::request_mode(unsigned next) {
  const ApbResult result = host.write(TIC_REG_MODE_REQ, next);
  check_held(result, "MODE_REQ write");

  // The mode in force follows at the end of the next cycle
  const bool reload = (mode == TIC_MODE_FOREGROUND) != (next == TIC_MODE_FOREGROUND);
  if (next == TIC_MODE_BYPASS && mode != TIC_MODE_BYPASS) {
    bypass.open(result.done + 1 + kLatency);
  } else if (next != TIC_MODE_BYPASS && mode == TIC_MODE_BYPASS) {
    bypass.close(result.done + kLatency);
  }
  mode = next;
  if (reload) shadow = active;
  correct_from(result.done + 1);
  return result;
}

ApbResult Tracker::write_shadow(tic::CoefKind kind, int lane, int32_t value) {
  const ApbResult result = host.write(coef_addr(false, kind, lane), host.coef_data(kind, value));
  check_held(result, "shadow write");
  set_coef(shadow, kind, lane, value);
  return result;
}

void Tracker::load(const tic::CoefSet& set) { load_some(set, 1.0); }

void Tracker::load_some(const tic::CoefSet& set, double share) {
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      if (share >= 1.0 || env.chance(share)) write_shadow(kind, lane, coef_value(set, kind, lane));
    }
  }
}

ApbResult Tracker::commit() {
  const ApbResult result = host.command(TIC_CMD_COMMIT);
  check_held(result, "COMMIT");
  active = shadow;
  correct_from(result.done + 1);
  busy_until = result.done + kCommitWindowEnd;
  return result;
}

ApbResult Tracker::restore(bool good_crc) {
  uint32_t crc = crc_bitserial(shadow);
  if (!good_crc) crc ^= 1u << env.uniform(0, 31);
  host.write(TIC_REG_RESTORE_CRC, crc);

  const ApbResult result = host.command(TIC_CMD_RESTORE);
  check_held(result, "RESTORE");
  const uint64_t a = result.done;
  if (good_crc) {
    // Commits as if a COMMIT had completed in cycle a+48
    active = shadow;
    correct_from(a + kRestoreDecide);
    busy_until = a + kRestoreWindowEnd;
  } else {
    shadow = active;
    busy_until = a + kRestoreDecide;
  }
  return result;
}

ApbResult Tracker::soft_reset() {
  const ApbResult result = host.command(TIC_CMD_SOFT_RESET);
  check_held(result, "SOFT_RESET");
  shadow = active;
  return result;
}

void Tracker::settle() {
  while (env.cycle() < busy_until) env.step();
}

void Tracker::check_bank(const std::string& what) {
  settle();
  host.expect_bank(true, active, what);
  host.expect_bank(false, shadow, what);
}

void Tracker::after_reset() {
  bypass.close(env.cycle());
  active = tic::CoefSet{};
  shadow = tic::CoefSet{};
  mode = TIC_MODE_FREEZE;
  busy_until = 0;
}

tic::CoefSet Tracker::specified_set() {
  // ±32 LSB offset, ±3% gain and ±1 ps skew
  tic::CoefSet set;
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    set.offset[lane] = static_cast<int32_t>(env.uniform_signed(-2048, 2047));
    set.gain[lane] = static_cast<int32_t>(env.uniform_signed(-1966, 1966));
    set.skew[lane] = static_cast<int32_t>(env.uniform_signed(-1510, 1510));
  }
  return set;
}

}  // namespace tb
