// Bit-exact arithmetic of the correction path and the bank CRC
#ifndef TIC_ARITH_H
#define TIC_ARITH_H

#include <array>
#include <cstdint>

#include "tic_model.h"

namespace tic {

// Number formats
constexpr int kSampleBits = 12;
constexpr int kOutBits = 14;
constexpr int kOffsetBits = 13;
constexpr int kGainBits = 12;
constexpr int kSkewBits = 12;
constexpr int kCoefKinds = 3;
constexpr int kCoefs = kCoefKinds * kLanes;
constexpr int32_t kOutMin = -8192;
constexpr int32_t kOutMax = 8191;

// Differentiator taps h1..h8
constexpr int kDiffTaps = 8;
constexpr std::array<int32_t, kDiffTaps> kDiffTap = {257, -116, 64, -36,
                                                      20,  -10,  4,  -1};

// The taps as signed powers of two, one partial-product row pair each
struct DiffDigit {
  int tap;       // j, 1..8
  int sign;      // +1 or -1
  int exponent;  // e
};
constexpr int kDiffDigits = 14;
constexpr std::array<DiffDigit, kDiffDigits> kDiffDigit = {{
    {1, +1, 8}, {1, +1, 0},
    {2, -1, 7}, {2, +1, 4}, {2, -1, 2},
    {3, +1, 6},
    {4, -1, 5}, {4, -1, 2},
    {5, +1, 4}, {5, +1, 2},
    {6, -1, 3}, {6, -1, 1},
    {7, +1, 2},
    {8, -1, 0},
}};

// Radix-4 Booth digits of a 10-bit applied coefficient
constexpr int kBoothBits = 10;
constexpr int kBoothDigits = 5;
using BoothDigits = std::array<int32_t, kBoothDigits>;

// Rounding constants of u, d and a
constexpr int32_t kGainBias = 3;
constexpr int32_t kDiffBias = 16;
constexpr int32_t kOutBias = 33;

// CRC-32 over the bank
constexpr uint32_t kCrcPoly = 0x04C11DB7u;
constexpr uint32_t kCrcInit = 0xFFFFFFFFu;

// Arithmetic shift right, rounding towards minus infinity
constexpr int64_t shift_right(int64_t value, int shift) {
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

// Low `bits` bits of value, read as two's complement
int32_t sign_extend(uint32_t value, int bits);

int coef_bits(CoefKind kind);

// B_0..B_4 of the low 10 bits of value, read as two's complement
BoothDigits booth_digits(int32_t value);

// Gain product p of x and ga = g >>> 2, LSB 2^-6 input LSB
int32_t gain_product(int32_t x, int32_t gain_applied);

// Gain and offset of one sample: u, LSB 1/16 input LSB
int32_t gain_stage(int32_t x, int32_t offset, int32_t gain);

// Differentiator input: r = u >>> 7, LSB 8 input LSB
int32_t diff_input(int32_t u);

// Differentiator sum d and its rounded output dr for the centre of
// r[m-8..m+8], LSB 4 and 8 input LSB per Ts
using DiffWindow = std::array<int32_t, 2 * kDiffTaps + 1>;
int32_t diff_sum(const DiffWindow& r);
int32_t diff_output(const DiffWindow& r);

// Skew product q of dr and ta = t >>> 2, LSB 2^-8 input LSB
int32_t skew_product(int32_t dr, int32_t skew_applied);

// Skew correction and output rounding: y, LSB 1/4 input LSB
int32_t skew_stage(int32_t u, int32_t dr, int32_t skew);

// One 16-bit word into the CRC, most significant bit first
uint32_t crc_step(uint32_t crc, uint16_t word);

// A coefficient as it enters the CRC, sign-extended from its field
uint16_t crc_word(CoefKind kind, int32_t value);

// Field of a coefficient set by kind
std::array<int32_t, kLanes>& coef_field(CoefSet& set, CoefKind kind);
const std::array<int32_t, kLanes>& coef_field(const CoefSet& set,
                                              CoefKind kind);

}  // namespace tic

#endif  // TIC_ARITH_H
