#include "tb_host.h"

namespace tb {

namespace {

const char* kind_name(tic::CoefKind kind) {
  switch (kind) {
    case tic::kOffset:
      return "OFFSET";
    case tic::kGain:
      return "GAIN";
    default:
      return "SKEW";
  }
}

std::string coef_name(bool active, tic::CoefKind kind, int lane) {
  return std::string(active ? "ACTIVE_" : "SHADOW_") + kind_name(kind) + "[" +
         std::to_string(lane) + "]";
}

}  // namespace

Host::Host(Env& env, Apb& apb) : env_(env), apb_(apb) {}

uint32_t Host::read(uint32_t addr) {
  const ApbResult result = apb_.read(addr);
  if (result.error) {
    fail("cycle " + std::to_string(result.done) + ": read of " + hex(addr) +
         " failed with PSLVERR");
  }
  return result.data;
}

ApbResult Host::write(uint32_t addr, uint32_t data, uint32_t strb) {
  const ApbResult result = apb_.write(addr, data, strb);
  if (result.error) {
    fail("cycle " + std::to_string(result.done) + ": write of " + hex(data) + " to " + hex(addr) +
         " failed with PSLVERR");
  }
  return result;
}

ApbResult Host::command(uint32_t bits) { return write(TIC_REG_CMD, bits); }

ApbResult Host::refused_write(uint32_t addr, uint32_t data, uint32_t strb) {
  const ApbResult result = apb_.write(addr, data, strb);
  if (!result.error) {
    fail("cycle " + std::to_string(result.done) + ": write of " + hex(data) + " to " + hex(addr) +
         " completed without PSLVERR");
  }
  return result;
}

ApbResult Host::refused_read(uint32_t addr) {
  const ApbResult result = apb_.read(addr);
  if (!result.error) {
    fail("cycle " + std::to_string(result.done) + ": read of " + hex(addr) +
         " completed without PSLVERR");
  }
  if (result.data != 0) {
    fail("cycle " + std::to_string(result.done) + ": failed read of " + hex(addr) + " returned " +
         hex(result.data));
  }
  return result;
}

void Host::expect_read(uint32_t addr, uint32_t value, const std::string& what) {
  const uint32_t seen = read(addr);
  if (seen != value) {
    fail("cycle " + std::to_string(env_.last().number) + ": " + what + " (" + hex(addr) +
         ") expected " + hex(value) + " seen " + hex(seen));
  }
}

ApbResult Host::set_mode(unsigned mode) {
  const ApbResult result = write(TIC_REG_MODE_REQ, mode);
  for (int poll = 0;; ++poll) {
    if ((status() & TIC_STATUS_MODE_MASK) == mode) break;
    if (poll == 100) fail("mode in force did not follow MODE_REQ = " + std::to_string(mode));
  }
  return result;
}

uint32_t Host::coef_data(tic::CoefKind kind, int32_t value) {
  // Bits above the field are ignored, so they get junk half of the time
  const int bits = field_bits(kind);
  const uint32_t field = static_cast<uint32_t>(value) & ((1u << bits) - 1u);
  const uint32_t above = static_cast<uint32_t>(env_.uniform(0, 0xFFFFFFFFu)) << bits;
  return env_.chance(0.5) ? static_cast<uint32_t>(value) : (field | above);
}

void Host::load_shadow(const tic::CoefSet& set) {
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      write(coef_addr(false, kind, lane), coef_data(kind, coef_value(set, kind, lane)));
    }
  }
}

tic::CoefSet Host::read_bank(bool active) {
  tic::CoefSet set;
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      const uint32_t data = read(coef_addr(active, kind, lane));
      const int32_t value = static_cast<int32_t>(data);
      if (value != sign_extend(data, field_bits(kind))) {
        fail("cycle " + std::to_string(env_.last().number) + ": " + coef_name(active, kind, lane) +
             " reads " + hex(data) + ", not sign-extended from its field");
      }
      set_coef(set, kind, lane, value);
    }
  }
  return set;
}

void Host::expect_bank(bool active, const tic::CoefSet& set, const std::string& what) {
  const tic::CoefSet seen = read_bank(active);
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      const int32_t want = coef_value(set, kind, lane);
      const int32_t got = coef_value(seen, kind, lane);
      if (want != got) {
        fail(what + ": " + coef_name(active, kind, lane) + " expected " + std::to_string(want) +
             " seen " + std::to_string(got));
      }
    }
  }
}

tic::CoefSet Host::random_set() {
  tic::CoefSet set;
  for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      set_coef(set, kind, lane,
               static_cast<int32_t>(env_.uniform_signed(coef_min(kind), coef_max(kind))));
    }
  }
  return set;
}

}  // namespace tb
