#include "tb_ref.h"

#include <algorithm>

#include "tic_regs.h"

namespace tb {

namespace {

int64_t shift_floor(int64_t value, int bits) {
  // Arithmetic shift on a signed value rounds towards minus infinity.
  return value >> bits;
}

// Radix-4 Booth recoding of bits v[2i+1], v[2i], v[2i-1]
constexpr std::array<int64_t, 8> kBoothTable = {0, 1, 1, 2, -2, -1, -1, 0};

int64_t booth(int64_t value, int digit) {
  const uint64_t bits = static_cast<uint64_t>(value) << 1;
  return kBoothTable[(bits >> (2 * digit)) & 7u];
}

// Partial-product rows of a product with the Booth digits of `coefficient`,
// negated when `negate` is set. Rows whose LSB lies below `cut` are floored
// there, a negative one after its one's complement, and the others are exact.
int64_t booth_product(int64_t coefficient, bool negate, int64_t multiplicand, int cut) {
  int64_t sum = 0;
  for (int i = 0; i < 5; ++i) {
    const int64_t digit = negate ? -booth(coefficient, i) : booth(coefficient, i);
    if (2 * i >= cut) {
      sum += digit * multiplicand * (int64_t{1} << (2 * i - cut));
    } else {
      const int64_t row = digit * multiplicand - (digit < 0 ? 1 : 0);
      sum += shift_floor(row * (int64_t{1} << (2 * i)), cut);
    }
  }
  return sum;
}

// Tap digits: tap j, then the exponents of its positive and negative digits
struct TapDigits {
  int tap;
  std::vector<int> plus;
  std::vector<int> minus;
};

const std::vector<TapDigits>& tap_digits() {
  static const std::vector<TapDigits> digits = {
      {1, {8, 0}, {}}, {2, {4}, {7, 2}}, {3, {6}, {}}, {4, {}, {5, 2}},
      {5, {4, 2}, {}}, {6, {}, {3, 1}},  {7, {2}, {}}, {8, {}, {0}},
  };
  return digits;
}

}  // namespace

int field_bits(tic::CoefKind kind) {
  switch (kind) {
    case tic::kOffset:
      return TIC_OFFSET_BITS;
    case tic::kGain:
      return TIC_GAIN_BITS;
    default:
      return TIC_SKEW_BITS;
  }
}

int32_t coef_min(tic::CoefKind kind) { return -(1 << (field_bits(kind) - 1)); }
int32_t coef_max(tic::CoefKind kind) { return (1 << (field_bits(kind) - 1)) - 1; }

int32_t coef_value(const tic::CoefSet& set, tic::CoefKind kind, int lane) {
  switch (kind) {
    case tic::kOffset:
      return set.offset[lane];
    case tic::kGain:
      return set.gain[lane];
    default:
      return set.skew[lane];
  }
}

void set_coef(tic::CoefSet& set, tic::CoefKind kind, int lane, int32_t value) {
  switch (kind) {
    case tic::kOffset:
      set.offset[lane] = value;
      break;
    case tic::kGain:
      set.gain[lane] = value;
      break;
    default:
      set.skew[lane] = value;
      break;
  }
}

bool same_set(const tic::CoefSet& a, const tic::CoefSet& b) {
  return a.offset == b.offset && a.gain == b.gain && a.skew == b.skew;
}

LaneStage gain_offset(const Word& x, bool valid, const tic::CoefSet& set) {
  LaneStage stage;
  for (int k = 0; k < tic::kLanes; ++k) {
    const int64_t sample = valid ? x[k] : 0;
    const int64_t gain = shift_floor(set.gain[k], 2);
    const int64_t z = 64 * sample + booth_product(gain, false, sample, 8) - set.offset[k] + 3;
    stage.u[k] = static_cast<int32_t>(shift_floor(z, 2));
    stage.r[k] = static_cast<int32_t>(shift_floor(stage.u[k], 7));
  }
  return stage;
}

Word correct(const LaneStage& previous, const LaneStage& current, const LaneStage& next,
             const tic::CoefSet& set) {
  // Three words of r in stream order, the current word in the middle
  std::array<int32_t, 3 * tic::kLanes> stream{};
  for (int k = 0; k < tic::kLanes; ++k) {
    stream[k] = previous.r[k];
    stream[tic::kLanes + k] = current.r[k];
    stream[2 * tic::kLanes + k] = next.r[k];
  }

  Word y{};
  for (int k = 0; k < tic::kLanes; ++k) {
    const int m = tic::kLanes + k;
    int64_t d = 16;
    for (const TapDigits& tap : tap_digits()) {
      const int64_t ahead = stream[m + tap.tap];
      const int64_t behind = stream[m - tap.tap];
      for (const int e : tap.plus) {
        const int64_t weight = int64_t{1} << e;
        d += shift_floor(ahead * weight, 7) + shift_floor((-behind - 1) * weight, 7);
      }
      for (const int e : tap.minus) {
        const int64_t weight = int64_t{1} << e;
        d += shift_floor(behind * weight, 7) + shift_floor((-ahead - 1) * weight, 7);
      }
    }
    const int64_t dr = shift_floor(d, 1);

    // The skew product subtracts through negated digits
    const int64_t skew = shift_floor(set.skew[k], 2);
    const int64_t q = booth_product(skew, true, dr, 5);
    const int64_t a = 16 * static_cast<int64_t>(current.u[k]) + q + 33;
    y[k] = static_cast<int32_t>(std::clamp<int64_t>(shift_floor(a, 6), kOutMin, kOutMax));
  }
  return y;
}

uint32_t crc_bitserial(const tic::CoefSet& set) {
  std::vector<int32_t> words;
  words.insert(words.end(), set.offset.begin(), set.offset.end());
  words.insert(words.end(), set.gain.begin(), set.gain.end());
  words.insert(words.end(), set.skew.begin(), set.skew.end());

  uint32_t crc = TIC_CRC_INIT;
  for (const int32_t value : words) {
    const uint32_t word = static_cast<uint32_t>(value) & 0xFFFFu;
    for (int bit = 15; bit >= 0; --bit) {
      const uint32_t feedback = (crc >> 31) ^ ((word >> bit) & 1u);
      crc <<= 1;
      if (feedback) crc ^= TIC_CRC_POLY;
    }
  }
  return crc;
}

const std::vector<Register>& control_registers() {
  // Reset values from the register header, defined bits from the register map
  static const std::vector<Register> registers = {
      {TIC_REG_ID, "ID", Access::kReadOnly, TIC_ID_VALUE, 0xFFFFFFFFu},
      {TIC_REG_MODE_REQ, "MODE_REQ", Access::kReadWrite, TIC_MODE_FREEZE, 0x3u},
      {TIC_REG_STATUS, "STATUS", Access::kReadOnly, 0, 0xFFu},
      {TIC_REG_CMD, "CMD", Access::kWriteOnly, 0, 0x1Fu},
      {TIC_REG_IRQ_STATUS, "IRQ_STATUS", Access::kWriteOneClear, 0, TIC_IRQ_MASK},
      {TIC_REG_IRQ_ENABLE, "IRQ_ENABLE", Access::kReadWrite, 0, TIC_IRQ_MASK},
      {TIC_REG_SNAP_CRC, "SNAP_CRC", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_RESTORE_CRC, "RESTORE_CRC", Access::kReadWrite, 0, 0xFFFFFFFFu},
      {TIC_REG_UPDATE_CFG, "UPDATE_CFG", Access::kReadWrite, TIC_RESET_UPDATE_CFG,
       TIC_UPDATE_CFG_LOG_WINDOWS_MASK | TIC_UPDATE_CFG_LOOP_ENABLE_MASK},
      {TIC_REG_OFFSET_STEP, "OFFSET_STEP", Access::kReadWrite, TIC_RESET_OFFSET_STEP, 0x1FFF1F1Fu},
      {TIC_REG_GAIN_STEP, "GAIN_STEP", Access::kReadWrite, TIC_RESET_GAIN_STEP, 0x1FFF1F1Fu},
      {TIC_REG_SKEW_STEP, "SKEW_STEP", Access::kReadWrite, TIC_RESET_SKEW_STEP, 0x1FFF1F1Fu},
      {TIC_REG_OFFSET_STEP_MAX, "OFFSET_STEP_MAX", Access::kReadWrite, TIC_RESET_STEP_MAX, 0xFFFFu},
      {TIC_REG_GAIN_STEP_MAX, "GAIN_STEP_MAX", Access::kReadWrite, TIC_RESET_STEP_MAX, 0xFFFFu},
      {TIC_REG_SKEW_STEP_MAX, "SKEW_STEP_MAX", Access::kReadWrite, TIC_RESET_STEP_MAX, 0xFFFFu},
      {TIC_REG_QUAL_LEVEL, "QUAL_LEVEL", Access::kReadWrite, TIC_RESET_QUAL_LEVEL, 0xFFFu},
      {TIC_REG_POWER_FLOOR, "POWER_FLOOR", Access::kReadWrite, TIC_RESET_POWER_FLOOR, 0xFFFFFFu},
      {TIC_REG_CLIP_CFG, "CLIP_CFG", Access::kReadWrite, TIC_RESET_CLIP_CFG, 0x1Fu},
      {TIC_REG_FREEZE_CFG, "FREEZE_CFG", Access::kReadWrite, TIC_RESET_FREEZE_CFG, 0x1F1F1F1Fu},
      {TIC_REG_HOLDOFF, "HOLDOFF", Access::kReadWrite, TIC_RESET_HOLDOFF, 0xFFFFFFFFu},
      {TIC_REG_STARVE_LIMIT, "STARVE_LIMIT", Access::kReadWrite, TIC_RESET_STARVE_LIMIT, 0xFFFFFFu},
      {TIC_REG_CONV_CFG, "CONV_CFG", Access::kReadWrite, TIC_RESET_CONV_CFG, 0xFFFFFFu},
      {TIC_REG_DIV_CFG, "DIV_CFG", Access::kReadWrite, TIC_RESET_DIV_CFG, 0xFFFFFFu},
      {TIC_REG_HEALTH_OFFSET, "HEALTH_OFFSET", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_HEALTH_GAIN, "HEALTH_GAIN", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_HEALTH_SKEW, "HEALTH_SKEW", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_UPDATE_COUNT, "UPDATE_COUNT", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_WINDOW_COUNT, "WINDOW_COUNT", Access::kReadOnly, 0, 0xFFFFFFFFu},
      {TIC_REG_GEAR, "GEAR", Access::kReadOnly, 0, 0x1F1F1Fu},
  };
  return registers;
}

const Register* find_register(uint32_t addr) {
  for (const Register& reg : control_registers()) {
    if (reg.addr == (addr & ~3u)) return &reg;
  }
  return nullptr;
}

bool coef_register(uint32_t addr, bool* active, tic::CoefKind* kind, int* lane) {
  const uint32_t word = addr & 0xFFCu;
  for (const bool is_active : {false, true}) {
    for (const tic::CoefKind each : {tic::kOffset, tic::kGain, tic::kSkew}) {
      const uint32_t base = coef_addr(is_active, each, 0);
      if (word >= base && word < base + 4u * tic::kLanes) {
        if (active) *active = is_active;
        if (kind) *kind = each;
        if (lane) *lane = static_cast<int>((word - base) / 4u);
        return true;
      }
    }
  }
  return false;
}

bool stat_register(uint32_t addr) {
  const uint32_t word = addr & 0xFFCu;
  return word >= TIC_REG_STAT_FIRST && word <= TIC_REG_STAT_LAST;
}

bool mapped(uint32_t addr) {
  return find_register(addr) != nullptr || coef_register(addr, nullptr, nullptr, nullptr) ||
         stat_register(addr);
}

uint32_t coef_addr(bool active, tic::CoefKind kind, int lane) {
  const uint32_t k = static_cast<uint32_t>(lane);
  switch (kind) {
    case tic::kOffset:
      return active ? TIC_REG_ACTIVE_OFFSET(k) : TIC_REG_SHADOW_OFFSET(k);
    case tic::kGain:
      return active ? TIC_REG_ACTIVE_GAIN(k) : TIC_REG_SHADOW_GAIN(k);
    default:
      return active ? TIC_REG_ACTIVE_SKEW(k) : TIC_REG_SHADOW_SKEW(k);
  }
}

}  // namespace tb
