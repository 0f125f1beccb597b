// Independent calculations used beside the reference model
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bench_common.h"
#include "tic_model.h"

namespace tb {

using Word = std::array<int32_t, tic::kLanes>;

constexpr int32_t kSampleMin = -2048;
constexpr int32_t kSampleMax = 2047;
constexpr int32_t kOutMin = -8192;
constexpr int32_t kOutMax = 8191;
constexpr int kLatency = 6;

using testbench::sign_extend;
int field_bits(tic::CoefKind kind);
int32_t coef_min(tic::CoefKind kind);
int32_t coef_max(tic::CoefKind kind);
int32_t coef_value(const tic::CoefSet& set, tic::CoefKind kind, int lane);
void set_coef(tic::CoefSet& set, tic::CoefKind kind, int lane, int32_t value);
bool same_set(const tic::CoefSet& a, const tic::CoefSet& b);

// Correction of one input word with its neighbours
struct LaneStage {
  Word u{};
  Word r{};
};
LaneStage gain_offset(const Word& x, bool valid, const tic::CoefSet& set);
Word correct(const LaneStage& previous, const LaneStage& current, const LaneStage& next,
             const tic::CoefSet& set);

// CRC of the bank, one bit per step
uint32_t crc_bitserial(const tic::CoefSet& set);

// Register map as the specification gives it
enum class Access { kReadOnly, kReadWrite, kWriteOnly, kWriteOneClear };

struct Register {
  uint32_t addr;
  const char* name;
  Access access;
  uint32_t reset;
  uint32_t mask;
};

const std::vector<Register>& control_registers();
const Register* find_register(uint32_t addr);
bool coef_register(uint32_t addr, bool* active, tic::CoefKind* kind, int* lane);
bool stat_register(uint32_t addr);
bool mapped(uint32_t addr);
uint32_t coef_addr(bool active, tic::CoefKind kind, int lane);

}  // namespace tb
