// Bit-exact arithmetic of the correction path and the bank CRC

#include "tic_arith.h"

#include <algorithm>
#include <cmath>

namespace tic {

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (bits >= 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  const int64_t field = value & mask;
  const int64_t sign = int64_t{1} << (bits - 1);
  return static_cast<int32_t>((field & sign) ? field - 2 * sign : field);
}

int coef_bits(CoefKind kind) {
  switch (kind) {
    case kOffset:
      return kOffsetBits;
    case kGain:
      return kGainBits;
    case kSkew:
      return kSkewBits;
  }
  return kOffsetBits;
}

BoothDigits booth_digits(int32_t value) {
  const uint32_t mask = (1u << kBoothBits) - 1u;
  const uint32_t field = static_cast<uint32_t>(value) & mask;
  auto bit = [field](int index) {
    return index < 0 ? 0 : static_cast<int32_t>((field >> index) & 1u);
  };
  BoothDigits digits{};
  for (int i = 0; i < kBoothDigits; ++i) {
    digits[i] = bit(2 * i - 1) + bit(2 * i) - 2 * bit(2 * i + 1);
  }
  return digits;
}

int32_t gain_product(int32_t x, int32_t gain_applied) {
  const BoothDigits digits = booth_digits(gain_applied);

  // Rows 0 to 3 lose their columns below 2^8, and with them the carry-in
  // that would complete a negative row
  int64_t product = 0;
  for (int i = 0; i < kBoothDigits - 1; ++i) {
    const int64_t row = int64_t{digits[i]} * x - (digits[i] < 0 ? 1 : 0);
    product += shift_right(row * (int64_t{1} << (2 * i)), 8);
  }
  product += int64_t{digits[kBoothDigits - 1]} * x;
  return static_cast<int32_t>(product);
}

int32_t gain_stage(int32_t x, int32_t offset, int32_t gain) {
  const int32_t gain_applied = static_cast<int32_t>(shift_right(gain, 2));
  const int64_t z = int64_t{64} * x + gain_product(x, gain_applied) - offset +
                    kGainBias;
  return static_cast<int32_t>(shift_right(z, 2));
}

int32_t diff_input(int32_t u) {
  return static_cast<int32_t>(shift_right(u, 7));
}

int32_t diff_sum(const DiffWindow& r) {
  int64_t sum = kDiffBias;
  for (const DiffDigit& digit : kDiffDigit) {
    const int64_t ahead = r[kDiffTaps + digit.tap];
    const int64_t behind = r[kDiffTaps - digit.tap];
    const int64_t ra = digit.sign > 0 ? ahead : behind;
    const int64_t rb = digit.sign > 0 ? behind : ahead;
    const int64_t weight = int64_t{1} << digit.exponent;
    sum += shift_right(ra * weight, 7) + shift_right((-rb - 1) * weight, 7);
  }
  return static_cast<int32_t>(sum);
}

int32_t diff_output(const DiffWindow& r) {
  return static_cast<int32_t>(shift_right(diff_sum(r), 1));
}

int32_t skew_product(int32_t dr, int32_t skew_applied) {
  const BoothDigits digits = booth_digits(skew_applied);

  // Negated digits make the product subtract, and rows 0 to 2 are floored
  // at 2^5
  int64_t product = 0;
  for (int i = 0; i < 3; ++i) {
    const int64_t digit = -digits[i];
    const int64_t row = digit * dr - (digit < 0 ? 1 : 0);
    product += shift_right(row * (int64_t{1} << (2 * i)), 5);
  }
  product += 2 * int64_t{-digits[3]} * dr + 8 * int64_t{-digits[4]} * dr;
  return static_cast<int32_t>(product);
}

int32_t skew_stage(int32_t u, int32_t dr, int32_t skew) {
  const int32_t skew_applied = static_cast<int32_t>(shift_right(skew, 2));
  const int64_t acc =
      int64_t{16} * u + skew_product(dr, skew_applied) + kOutBias;
  const int64_t y = shift_right(acc, 6);
  return static_cast<int32_t>(std::clamp<int64_t>(y, kOutMin, kOutMax));
}

uint32_t crc_step(uint32_t crc, uint16_t word) {
  for (int bit = 15; bit >= 0; --bit) {
    const bool feedback = ((crc >> 31) ^ (word >> bit)) & 1u;
    crc <<= 1;
    if (feedback) crc ^= kCrcPoly;
  }
  return crc;
}

uint16_t crc_word(CoefKind kind, int32_t value) {
  const int32_t field = sign_extend(static_cast<uint32_t>(value),
                                    coef_bits(kind));
  return static_cast<uint16_t>(static_cast<uint32_t>(field) & 0xFFFFu);
}

std::array<int32_t, kLanes>& coef_field(CoefSet& set, CoefKind kind) {
  switch (kind) {
    case kGain:
      return set.gain;
    case kSkew:
      return set.skew;
    case kOffset:
      break;
  }
  return set.offset;
}

const std::array<int32_t, kLanes>& coef_field(const CoefSet& set,
                                              CoefKind kind) {
  return coef_field(const_cast<CoefSet&>(set), kind);
}

// Public helpers

uint32_t bank_crc(const CoefSet& set) {
  uint32_t crc = kCrcInit;
  for (int kind = 0; kind < kCoefKinds; ++kind) {
    const auto coef_kind = static_cast<CoefKind>(kind);
    for (int32_t value : coef_field(set, coef_kind)) {
      crc = crc_step(crc, crc_word(coef_kind, value));
    }
  }
  return crc;
}

double diff_gain_weighted_error(double k) {
  // Largest w |G(w) / K - 1| over 0.02 .. 0.40 fs, G(w) = D(w) / (256 w)
  const double pi = std::acos(-1.0);
  const double w_low = 2.0 * pi * 0.02;
  const double w_high = 2.0 * pi * 0.40;
  const int points = 20000;
  double worst = 0.0;
  for (int i = 0; i <= points; ++i) {
    const double w = w_low + (w_high - w_low) * i / points;
    double response = 0.0;
    for (int j = 1; j <= kDiffTaps; ++j) {
      response += 2.0 * kDiffTap[j - 1] * std::sin(j * w);
    }
    worst = std::fmax(worst, w * std::fabs(response / (w * 256.0) / k - 1.0));
  }
  return worst;
}

double diff_gain_k() {
  // The weighted error is convex in 1/K, so a ternary search finds the minimax
  double low = 0.9;
  double high = 1.2;
  for (int step = 0; step < 100; ++step) {
    const double third = (high - low) / 3.0;
    if (diff_gain_weighted_error(low + third) < diff_gain_weighted_error(high - third)) {
      high = high - third;
    } else {
      low = low + third;
    }
  }
  return 0.5 * (low + high);
}

}  // namespace tic
