// Register access tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"
#include "tb_tracker.h"
#include "tic_regs.h"
#include "tic_stats_model.h"

namespace tb {

namespace {

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if (strb & (1u << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

bool log_windows_legal(uint32_t value) {
  const uint32_t log_windows = value & TIC_UPDATE_CFG_LOG_WINDOWS_MASK;
  return log_windows >= 12 && log_windows <= 16;
}

// Every mapped register, in map order
std::vector<uint32_t> read_all(Host& host) {
  std::vector<uint32_t> values;
  for (const Register& reg : control_registers()) values.push_back(host.read(reg.addr));
  for (const bool active : {false, true}) {
    for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        values.push_back(host.read(coef_addr(active, kind, lane)));
      }
    }
  }
  return values;
}

// In TRACK, WINDOW_COUNT counts the kept windows by itself, so a refused
// write is only checked against the registers that cannot move on their own
void expect_unchanged(Host& host, const std::vector<uint32_t>& before, const std::string& what,
                      bool track = false) {
  const std::vector<uint32_t> after = read_all(host);
  const size_t controls = control_registers().size();
  for (size_t i = 0; i < before.size(); ++i) {
    if (track && i < controls && control_registers()[i].addr == TIC_REG_WINDOW_COUNT) continue;
    if (before[i] != after[i]) {
      std::string name;
      if (i < controls) {
        name = control_registers()[i].name;
      } else {
        name = "coefficient register " + std::to_string(i - controls);
      }
      fail(what + " changed " + name + " from " + hex(before[i]) + " to " + hex(after[i]));
    }
  }
}

}  // namespace

void test_reg_reset_access(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;

  // Reset values, also through addresses with bits 1:0 set
  for (const Register& reg : control_registers()) {
    host.expect_read(reg.addr, reg.reset, std::string(reg.name) + " reset value");
    host.expect_read(reg.addr | static_cast<uint32_t>(env.uniform(1, 3)), reg.reset,
                     std::string(reg.name) + " through paddr[1:0] != 0");
  }
  if (host.read(TIC_REG_ID) != TIC_ID_VALUE) fail("ID does not read TIC_ID_VALUE");
  host.expect_bank(false, tic::CoefSet{}, "shadow bank after reset");
  host.expect_bank(true, tic::CoefSet{}, "active bank after reset");

  // Read-only registers refuse writes and keep their value
  for (const bool foreground : {false, true}) {
    if (foreground) host.write(TIC_REG_MODE_REQ, TIC_MODE_FOREGROUND);
    std::vector<uint32_t> before = read_all(host);
    for (const Register& reg : control_registers()) {
      if (reg.access != Access::kReadOnly) continue;
      host.refused_write(reg.addr, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)),
                         static_cast<uint32_t>(env.uniform(1, 15)));
    }
    for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        host.refused_write(coef_addr(true, kind, lane),
                           static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)));
      }
    }
    expect_unchanged(host, before, "a write to a read-only register");
  }
  host.write(TIC_REG_MODE_REQ, TIC_MODE_FREEZE);

  // Unmapped addresses fail both ways, and the statistics window is read-only
  std::vector<uint32_t> before = read_all(host);
  int unmapped = 0;
  int statistics = 0;
  for (uint32_t addr = 0; addr < 0x1000u; addr += 4) {
    const uint32_t byte = static_cast<uint32_t>(env.uniform(0, 3));
    if (stat_register(addr)) {
      ++statistics;
      host.read(addr | byte);
      host.refused_write(addr | byte, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)),
                         static_cast<uint32_t>(env.uniform(0, 15)));
      continue;
    }
    if (mapped(addr)) continue;
    ++unmapped;
    host.refused_read(addr | byte);
    host.refused_write(addr | byte, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)),
                       static_cast<uint32_t>(env.uniform(0, 15)));
  }
  if (statistics != 64 + 16 + 6 || unmapped != 1024 - 29 - 96 - statistics) {
    fail("register map walk counted " + std::to_string(statistics) + " statistics and " +
         std::to_string(unmapped) + " unmapped words");
  }
  expect_unchanged(host, before, "an access to an unmapped address or the statistics window");

  // CMD is write-only and reads 0
  host.command(TIC_CMD_RELEASE);
  host.expect_read(TIC_REG_CMD, 0, "CMD after a write");

  // Undefined bits read 0 and ignore writes
  for (const Register& reg : control_registers()) {
    if (reg.access != Access::kReadWrite || reg.addr == TIC_REG_MODE_REQ) continue;
    // LOG_WINDOWS cannot take all ones, so it gets its largest legal value
    const uint32_t ones =
        reg.addr == TIC_REG_UPDATE_CFG ? (~TIC_UPDATE_CFG_LOG_WINDOWS_MASK | 16u) : 0xFFFFFFFFu;
    host.write(reg.addr, ones);
    host.expect_read(reg.addr, ones & reg.mask, std::string(reg.name) + " after writing all ones");
    const uint32_t zero = reg.addr == TIC_REG_UPDATE_CFG ? 12u : 0u;
    host.write(reg.addr, zero | ~reg.mask);
    host.expect_read(reg.addr, zero, std::string(reg.name) + " after writing only undefined bits");
    host.write(reg.addr, reg.reset);
  }
  host.write(TIC_REG_MODE_REQ, 0xFFFFFFFCu);
  host.expect_read(TIC_REG_MODE_REQ, 0, "MODE_REQ after writing only undefined bits");
  host.write(TIC_REG_IRQ_STATUS, 0xFFFFFFFFu);
  host.expect_read(TIC_REG_IRQ_STATUS, 0, "IRQ_STATUS after a W1C with nothing set");

  // Coefficient fields: sign extension, and bits above the field ignored
  Tracker tracker(bench);
  tracker.set_mode(TIC_MODE_FOREGROUND);
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    const int bits = field_bits(kind);
    const uint32_t field = (1u << bits) - 1u;
    const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
    const uint32_t addr = coef_addr(false, kind, lane);
    const struct {
      uint32_t data;
      int32_t value;
    } cases[] = {
        {0xFFFFFFFFu, -1},
        {0xFFFFFFFBu, -5},
        {field >> 1, coef_max(kind)},
        {(field >> 1) + 1, coef_min(kind)},
        {~field | 3u, 3},
        {0x80000000u | (field >> 1), coef_max(kind)},
    };
    for (const auto& each : cases) {
      host.write(addr, each.data);
      host.expect_read(addr, static_cast<uint32_t>(each.value),
                       "coefficient write " + hex(each.data));
    }
    host.write(addr, 0);
  }
  tracker.set_mode(TIC_MODE_FREEZE);
  host.expect_bank(false, tic::CoefSet{}, "shadow bank after leaving FOREGROUND");
}

void test_reg_pstrb(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;

  // Read-write registers: only strobed bytes change
  for (const Register& reg : control_registers()) {
    if (reg.access != Access::kReadWrite) continue;
    uint32_t value = reg.reset;
    for (int trial = 0; trial < 48; ++trial) {
      const uint32_t data = static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu));
      const uint32_t strb =
          trial < 16 ? static_cast<uint32_t>(trial) : static_cast<uint32_t>(env.uniform(0, 15));
      const uint32_t bytes = byte_mask(strb);
      const uint32_t merged = ((value & ~bytes) | (data & bytes)) & reg.mask;
      const bool legal = reg.addr != TIC_REG_UPDATE_CFG || log_windows_legal(merged);
      const ApbResult result = apb.write(reg.addr, data, strb);
      if (result.error == legal) {
        fail(std::string(reg.name) + " write of " + hex(data) + " with PSTRB " +
             std::to_string(strb) + (legal ? " failed" : " was accepted"));
      }
      if (legal) value = merged;
      host.expect_read(reg.addr, value, std::string(reg.name) + " after a strobed write");
    }
    if (reg.addr == TIC_REG_MODE_REQ) host.write(reg.addr, TIC_MODE_FREEZE);
  }

  // Coefficients merge into the sign-extended value
  Tracker tracker(bench);
  tracker.set_mode(TIC_MODE_FOREGROUND);
  for (int trial = 0; trial < 400; ++trial) {
    const auto kind = static_cast<tic::CoefKind>(env.uniform(0, 2));
    const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
    const uint32_t data = static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu));
    const uint32_t strb = static_cast<uint32_t>(env.uniform(0, 15));
    const uint32_t current = static_cast<uint32_t>(coef_value(tracker.shadow, kind, lane));
    const uint32_t bytes = byte_mask(strb);
    const int32_t value = sign_extend((current & ~bytes) | (data & bytes), field_bits(kind));
    const ApbResult result = host.write(coef_addr(false, kind, lane), data, strb);
    tracker.check_held(result, "strobed shadow write");
    set_coef(tracker.shadow, kind, lane, value);
    host.expect_read(coef_addr(false, kind, lane), static_cast<uint32_t>(value),
                     "shadow coefficient after a strobed write");
    if (trial % 50 == 49) {
      tracker.commit();
      tracker.check_bank("bank after strobed writes");
    }
  }

  // The merge must use the register's own value while the snapshot walk reads the bank
  for (int trial = 0; trial < 48; ++trial) {
    const auto kind = static_cast<tic::CoefKind>(env.uniform(0, 2));
    const int lane = static_cast<int>(env.uniform(0, tic::kLanes - 1));
    const uint32_t data = static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu));
    const uint32_t strb = static_cast<uint32_t>(env.uniform(1, 14));
    const uint32_t current = static_cast<uint32_t>(coef_value(tracker.shadow, kind, lane));
    const uint32_t bytes = byte_mask(strb);
    const int32_t value = sign_extend((current & ~bytes) | (data & bytes), field_bits(kind));

    const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
    apb.start_at = snapshot.done + 1 + static_cast<uint64_t>(trial);
    const ApbResult result = host.write(coef_addr(false, kind, lane), data, strb);
    set_coef(tracker.shadow, kind, lane, value);
    wait_snap_valid(env, host, snapshot.done);
    host.expect_read(coef_addr(false, kind, lane), static_cast<uint32_t>(value),
                     "shadow coefficient after a strobed write in cycle a+" +
                         std::to_string(result.done - snapshot.done) + " of a snapshot walk");
    host.command(TIC_CMD_RELEASE);
  }
  tracker.check_bank("bank after strobed writes during snapshot walks");
}

void test_reg_merge_hold(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;
  Tracker tracker(bench);
  tracker.set_mode(TIC_MODE_FOREGROUND);
  tracker.load(host.random_set());
  tracker.commit();

  // A SHADOW write needs the read port when exactly one of PSTRB[1:0] is high
  const std::vector<uint32_t> merging = {0x1, 0x2, 0x5, 0x6, 0x9, 0xA, 0xD, 0xE};
  const std::vector<uint32_t> whole = {0x0, 0x3, 0x4, 0x7, 0x8, 0xB, 0xC, 0xF};

  auto strobed = [&](tic::CoefKind kind, int lane, uint32_t strb, uint32_t data) {
    const uint32_t current = static_cast<uint32_t>(coef_value(tracker.shadow, kind, lane));
    const uint32_t bytes = byte_mask(strb);
    const ApbResult result = host.write(coef_addr(false, kind, lane), data, strb);
    set_coef(tracker.shadow, kind, lane,
             sign_extend((current & ~bytes) | (data & bytes), field_bits(kind)));
    return result;
  };
  auto random_kind = [&]() { return static_cast<tic::CoefKind>(env.uniform(0, 2)); };
  auto random_lane = [&]() { return static_cast<int>(env.uniform(0, tic::kLanes - 1)); };
  auto random_data = [&]() { return static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)); };
  auto expect_shadow = [&](tic::CoefKind kind, int lane, const std::string& what) {
    host.expect_read(coef_addr(false, kind, lane),
                     static_cast<uint32_t>(coef_value(tracker.shadow, kind, lane)), what);
  };

  // One merging write, held to the walk's end unless its access phase may fall outside the walk
  auto merging_write = [&](uint64_t a, uint64_t setup, uint32_t strb, bool certain) {
    apb.start_at = setup;
    const auto kind = random_kind();
    const int lane = random_lane();
    const ApbResult held = strobed(kind, lane, strb, random_data());
    const uint64_t access = setup + 1;
    const bool after_walk = held.done >= a + 49 && held.done <= a + 52;
    const bool at_once = held.done == access && !certain;
    if (!after_walk && !at_once) {
      fail("cycle " + std::to_string(held.done) + ": SHADOW write with PSTRB " + hex(strb) +
           " whose access phase began in cycle a+" + std::to_string(access - a) +
           " of a snapshot walk completed in cycle a+" + std::to_string(held.done - a) +
           ", expected a+49 to a+52" + (certain ? "" : " or at once"));
    }
    return std::make_pair(kind, lane);
  };

  // Snapshot walk: whole-field writes pass and a merging write waits for the walk's end. The
  // merging write goes inside the walk's certain part, into its first cycles or up to its end.
  for (int round = 0; round < 24; ++round) {
    tracker.load_some(host.random_set(), 0.3);
    const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
    const uint64_t a = snapshot.done;
    const uint32_t strb =
        round < 8 ? ((round / 2) % 2 ? 0x2u : 0x1u) : merging[env.uniform(0, merging.size() - 1)];
    const int placement = round % 4;
    std::vector<std::pair<tic::CoefKind, int>> touched;
    if (placement == 1) touched.push_back(merging_write(a, a + env.uniform(1, 2), strb, false));

    apb.start_at = std::max(a + 3, env.cycle());
    for (int i = 0; i < 3; ++i) {
      const uint32_t whole_strb = whole[(3 * round + i) % whole.size()];
      const auto kind = random_kind();
      const int lane = random_lane();
      const ApbResult result = strobed(kind, lane, whole_strb, random_data());
      if (result.done != result.setup + 1) {
        fail("cycle " + std::to_string(result.done) + ": SHADOW write with PSTRB " +
             hex(whole_strb) + " in cycle a+" + std::to_string(result.done - a) +
             " of a snapshot walk was held");
      }
      touched.emplace_back(kind, lane);
    }

    if (placement != 1) {
      if (env.cycle() + 1 > a + 46) fail("testbench fell behind the snapshot walk");
      const bool certain = placement != 3;
      const uint64_t setup = env.uniform(env.cycle() + 1, certain ? a + 46 : a + 50);
      touched.push_back(merging_write(a, setup, strb, certain));
    }

    wait_snap_valid(env, host, a);
    for (const auto& each : touched) {
      expect_shadow(each.first, each.second, "shadow coefficient after a write during a walk");
    }
    host.expect_read(TIC_REG_SNAP_CRC, crc_bitserial(tracker.active), "SNAP_CRC");
    host.command(TIC_CMD_RELEASE);
  }
  tracker.check_bank("bank after strobed writes during snapshot walks");

  // Restore check: every SHADOW write waits for the decision and, on a match, the commit
  const std::vector<uint32_t> during_check = {0x1, 0x2, 0x3, 0xC, 0xF};
  for (int round = 0; round < 20; ++round) {
    const bool good = round % 2 == 0;
    const uint32_t strb = during_check[(round / 2) % during_check.size()];
    tracker.load_some(host.random_set(), 0.5);
    const ApbResult restore = tracker.restore(good);
    const uint64_t a = restore.done;
    apb.start_at = a + 1 + env.uniform(0, 40);
    const auto kind = random_kind();
    const int lane = random_lane();
    const ApbResult held = strobed(kind, lane, strb, random_data());
    const uint64_t expected = a + (good ? 53 : 50);
    if (held.done != expected) {
      fail("cycle " + std::to_string(held.done) + ": SHADOW write with PSTRB " + hex(strb) +
           " during the restore check of a RESTORE in cycle " + std::to_string(a) + " with " +
           (good ? "a matching" : "a wrong") + " CRC completed in cycle a+" +
           std::to_string(held.done - a) + ", expected a+" + std::to_string(expected - a));
    }
    expect_shadow(kind, lane,
                  std::string("shadow coefficient merged after a ") + (good ? "good" : "bad") +
                      " restore");
    tracker.check_bank("bank after a write held by a restore check");
    if (!good) host.write(TIC_REG_IRQ_STATUS, TIC_IRQ_RESTORE_ERROR);
  }

  // Refused writes wait for the port like any other, then fail
  for (const unsigned mode : {TIC_MODE_FREEZE, TIC_MODE_BYPASS}) {
    tracker.set_mode(mode);
    const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
    const uint64_t a = snapshot.done;
    apb.start_at = a + 10;
    const uint32_t strb = mode == TIC_MODE_FREEZE ? 0x1u : 0x2u;
    const ApbResult refused =
        host.refused_write(coef_addr(false, random_kind(), random_lane()), random_data(), strb);
    if (refused.done < a + 49 || refused.done > a + 52) {
      fail("cycle " + std::to_string(refused.done) + ": refused SHADOW write with PSTRB " +
           hex(strb) + " during a snapshot walk completed in cycle a+" +
           std::to_string(refused.done - a) + ", expected a+49 to a+52");
    }
    wait_snap_valid(env, host, a);
    host.command(TIC_CMD_RELEASE);
  }
  tracker.check_bank("bank after refused writes during snapshot walks");
}

void test_reg_pslverr(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Tracker tracker(bench);

  tracker.set_mode(TIC_MODE_FOREGROUND);
  tracker.load(host.random_set());
  tracker.commit();
  tracker.load_some(host.random_set(), 0.5);

  auto refused = [&](const std::string& what, uint32_t addr, uint32_t data, uint32_t strb) {
    const std::vector<uint32_t> before = read_all(host);
    host.refused_write(addr, data, strb);
    env.step(env.uniform(0, 60));
    expect_unchanged(host, before, what, env.model.mode() == TIC_MODE_TRACK);
  };
  auto random_coef_addr = [&]() {
    return coef_addr(false, static_cast<tic::CoefKind>(env.uniform(0, 2)),
                     static_cast<int>(env.uniform(0, tic::kLanes - 1)));
  };

  // Shadow writes, COMMIT and RESTORE outside FOREGROUND
  for (const unsigned mode : {TIC_MODE_FREEZE, TIC_MODE_TRACK, TIC_MODE_BYPASS}) {
    const bool left_track = env.model.mode() == TIC_MODE_TRACK;
    tracker.set_mode(mode);

    // Windows kept before leaving TRACK may still reach WINDOW_COUNT
    if (left_track) env.step(tic::kWindowDelay);
    for (int i = 0; i < 4; ++i) {
      refused("shadow write outside FOREGROUND", random_coef_addr(),
              static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)),
              static_cast<uint32_t>(env.uniform(1, 15)));
    }
    refused("COMMIT outside FOREGROUND", TIC_REG_CMD, TIC_CMD_COMMIT, 0xF);
    host.write(TIC_REG_RESTORE_CRC, crc_bitserial(tracker.shadow));
    refused("RESTORE outside FOREGROUND", TIC_REG_CMD, TIC_CMD_RESTORE, 0xF);
  }

  // COMMIT, RESTORE and SNAPSHOT under the snapshot lock
  for (const unsigned mode : {TIC_MODE_FOREGROUND, TIC_MODE_FREEZE}) {
    tracker.set_mode(mode);
    if (mode == TIC_MODE_FOREGROUND) tracker.load_some(host.random_set(), 0.3);
    const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
    wait_snap_valid(env, host, snapshot.done);
    if (mode == TIC_MODE_FOREGROUND) {
      refused("COMMIT under the snapshot lock", TIC_REG_CMD, TIC_CMD_COMMIT, 0xF);
      host.write(TIC_REG_RESTORE_CRC, crc_bitserial(tracker.shadow));
      refused("RESTORE under the snapshot lock", TIC_REG_CMD, TIC_CMD_RESTORE, 0xF);
    }
    refused("SNAPSHOT under the snapshot lock", TIC_REG_CMD, TIC_CMD_SNAPSHOT, 0xF);
    host.command(TIC_CMD_RELEASE);
  }

  // CMD with more than one bit set, with and without the lock
  for (const unsigned mode : {TIC_MODE_FOREGROUND, TIC_MODE_FREEZE}) {
    tracker.set_mode(mode);
    for (uint32_t bits = 0; bits < 32; ++bits) {
      if ((bits & (bits - 1)) == 0) continue;
      refused("CMD " + hex(bits), TIC_REG_CMD, bits, 0xF);
    }
  }
  tracker.set_mode(TIC_MODE_FOREGROUND);
  const ApbResult snapshot = host.command(TIC_CMD_SNAPSHOT);
  wait_snap_valid(env, host, snapshot.done);
  refused("CMD COMMIT|RELEASE under the lock", TIC_REG_CMD, TIC_CMD_COMMIT | TIC_CMD_RELEASE, 0xF);
  host.command(TIC_CMD_RELEASE);

  // LOG_WINDOWS outside 12..16
  for (uint32_t log_windows = 0; log_windows <= TIC_UPDATE_CFG_LOG_WINDOWS_MASK; ++log_windows) {
    if (log_windows >= 12 && log_windows <= 16) continue;
    const uint32_t enable = static_cast<uint32_t>(env.uniform(0, 7))
                            << TIC_UPDATE_CFG_LOOP_ENABLE_LSB;
    refused("UPDATE_CFG with LOG_WINDOWS " + std::to_string(log_windows), TIC_REG_UPDATE_CFG,
            enable | log_windows, env.chance(0.5) ? 0xFu : 0x1u);
  }

  // Read-only and unmapped registers
  refused("write to STATUS", TIC_REG_STATUS, 0xFFFFFFFFu, 0xF);
  refused("write to SNAP_CRC", TIC_REG_SNAP_CRC, 0x12345678u, 0xF);
  refused("write to ACTIVE_GAIN[3]", coef_addr(true, tic::kGain, 3), 5, 0xF);
  refused("write to an unmapped address", 0x03Cu, 1, 0xF);
  refused("write to an unmapped address", 0x2C0u, 1, 0xF);
  refused("write to STAT_COUNT", TIC_REG_STAT_COUNT, 0xFFFFFFFFu, 0xF);
  refused("write to an unmapped address in the statistics window", 0x558u, 1, 0xF);
  host.refused_read(0x07Cu);
  host.refused_read(0x5FCu);
  host.refused_read(0xFFCu);
  tracker.check_bank("bank after the refused accesses");
}

// Reads whose PWDATA takes a new value in every wait state, which the APB
// protocol allows: every register, both banks and the statistics window
void test_reg_read_pwdata(Bench& bench) {
  Env& env = bench.env;
  Host& host = bench.host;
  Apb& apb = bench.apb;

  // Control registers away from their reset values
  for (const Register& reg : control_registers()) {
    if (reg.access != Access::kReadWrite || reg.addr == TIC_REG_MODE_REQ ||
        reg.addr == TIC_REG_UPDATE_CFG) {
      continue;
    }
    apb.write(reg.addr, static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu)));
  }
  host.write(TIC_REG_UPDATE_CFG, static_cast<uint32_t>(env.uniform(12, 16)));

  // Different sets in the two banks
  host.set_mode(TIC_MODE_FOREGROUND);
  const tic::CoefSet active = host.random_set();
  host.load_shadow(active);
  host.command(TIC_CMD_COMMIT);
  env.step(8);
  const tic::CoefSet shadow = host.random_set();
  host.load_shadow(shadow);

  apb.read_data_moves = true;
  uint64_t reads = 0;
  uint64_t moved = 0;
  auto read = [&](uint32_t addr) {
    const ApbResult result = apb.read(addr);
    if (result.error) {
      fail("cycle " + std::to_string(env.cycle()) + ": read of " + hex(addr) +
           " failed with PSLVERR");
    }
    ++reads;
    moved += result.waits > 0;
    return result.data;
  };
  for (int round = 0; round < 2; ++round) {
    for (const Register& reg : control_registers()) read(reg.addr);
    for (uint32_t addr = TIC_REG_STAT_FIRST; addr <= TIC_REG_STAT_LAST; addr += 4) read(addr);
    for (const bool in_active : {false, true}) {
      const tic::CoefSet& expected = in_active ? active : shadow;
      for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
        for (int lane = 0; lane < tic::kLanes; ++lane) {
          const int32_t value = sign_extend(read(coef_addr(in_active, kind, lane)),
                                            field_bits(kind));
          if (value != coef_value(expected, kind, lane)) {
            fail("cycle " + std::to_string(env.cycle()) + ": " +
                 (in_active ? "ACTIVE" : "SHADOW") + " lane " + std::to_string(lane) +
                 " reads " + std::to_string(value) + ", loaded " +
                 std::to_string(coef_value(expected, kind, lane)));
          }
        }
      }
    }
  }
  apb.read_data_moves = false;

  if (moved != reads) fail("a read completed without a wait state, so its PWDATA never changed");
  std::printf("reg_read_pwdata: %llu reads, %llu with PWDATA changed in a wait state\n",
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(moved));
}

void test_random_apb(Bench& bench) {
  Env& env = bench.env;
  Apb& apb = bench.apb;
  const uint64_t end = env.cycle() + bench.cycles(300'000);
  uint64_t next_reset = env.cycle() + env.uniform(20'000, 80'000);
  uint64_t transfers = 0;
  uint64_t errors = 0;

  // Clean commands as the RTL took them, to show the traffic reached every one
  std::array<uint64_t, 5> commands{};
  const int monitor = env.add_monitor([&](Env& e) {
    const Cycle& now = e.last();
    const tic::PortIn& bus = now.in;
    if (bus.rst_n && bus.psel && bus.penable && bus.pwrite && now.seen.pready &&
        !now.seen.pslverr && (bus.paddr & 0xFFCu) == TIC_REG_CMD && (bus.pstrb & 1u)) {
      for (int bit = 0; bit < 5; ++bit) commands[bit] += bus.pwdata == (1u << bit);
    }
  });

  while (env.cycle() < end) {
    apb.gap_max = env.chance(0.05) ? 40 : 3;
    const double pick = std::uniform_real_distribution<double>(0.0, 1.0)(env.rng);
    const bool write = env.chance(0.5);
    const uint32_t strb = env.chance(0.6) ? 0xFu : static_cast<uint32_t>(env.uniform(0, 15));
    uint32_t addr = 0;
    uint32_t data = static_cast<uint32_t>(env.uniform(0, 0xFFFFFFFFu));

    // The end of a snapshot walk is bounded, so commands wait until it has certainly ended
    const bool walk_over = env.cycle() > env.snapshot_done() + 53;
    if (pick < 0.35) {
      addr =
          coef_addr(env.chance(0.6) ? false : true, static_cast<tic::CoefKind>(env.uniform(0, 2)),
                    static_cast<int>(env.uniform(0, tic::kLanes - 1)));
      if (env.chance(0.5)) data = static_cast<uint32_t>(env.uniform_signed(-4096, 4095));
    } else if (pick < 0.60) {
      const auto& registers = control_registers();
      addr = registers[env.uniform(0, registers.size() - 1)].addr;
      if (addr == TIC_REG_CMD && !walk_over) addr = TIC_REG_STATUS;
    } else if (pick < 0.75 && walk_over) {
      addr = TIC_REG_CMD;
      const double kind = std::uniform_real_distribution<double>(0.0, 1.0)(env.rng);
      if (kind < 0.7) {
        data = 1u << env.uniform(0, 4);
      } else if (kind < 0.8) {
        data = 0;
      } else if (kind < 0.9) {
        data = static_cast<uint32_t>(env.uniform(0, 31));
      }
      if (data == TIC_CMD_RESTORE && env.chance(0.7)) {
        // Mostly with the right CRC, so restores also commit
        tic::CoefSet shadow;
        for (const tic::CoefKind kind_each : {tic::kOffset, tic::kGain, tic::kSkew}) {
          for (int lane = 0; lane < tic::kLanes; ++lane) {
            set_coef(shadow, kind_each, lane, env.model.shadow(kind_each, lane));
          }
        }
        apb.write(TIC_REG_RESTORE_CRC, crc_bitserial(shadow));
      }
    } else if (pick < 0.87) {
      addr = TIC_REG_MODE_REQ;
      data = static_cast<uint32_t>(env.uniform(0, 3)) | (env.chance(0.1) ? 0xFFFFFFF0u : 0u);
    } else if (pick < 0.92) {
      const uint64_t words = (TIC_REG_STAT_LAST - TIC_REG_STAT_FIRST) / 4;
      addr = TIC_REG_STAT_FIRST + 4u * static_cast<uint32_t>(env.uniform(0, words));
    } else {
      do {
        addr = static_cast<uint32_t>(env.uniform(0, 0xFFF));
      } while (mapped(addr));
    }
    if (addr == TIC_REG_CMD && !walk_over) addr = TIC_REG_STATUS;

    const ApbResult result = write ? apb.write(addr, data, strb) : apb.read(addr);
    ++transfers;
    errors += result.error;

    if (env.cycle() >= next_reset && env.cycle() + 100 < end) {
      env.reset(env.uniform(8, 24));
      next_reset = env.cycle() + env.uniform(20'000, 80'000);
    }
  }
  env.remove(monitor);
  if (transfers < 1000 || errors == 0 || errors == transfers) {
    fail("random traffic too narrow: " + std::to_string(transfers) + " transfers, " +
         std::to_string(errors) + " with PSLVERR");
  }
  static const char* const names[] = {"COMMIT", "SOFT_RESET", "SNAPSHOT", "RELEASE", "RESTORE"};
  for (int bit = 0; bit < 5; ++bit) {
    if (commands[bit] == 0)
      fail(std::string("random traffic never completed a clean ") + names[bit]);
  }
}

}  // namespace tb
