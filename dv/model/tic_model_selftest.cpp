// Self-test of the reference model against hand calculations

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <exception>
#include <functional>
#include <string>
#include <vector>

#include "tic_arith.h"
#include "tic_loop_model.h"
#include "tic_model.h"
#include "tic_selftest_bench.h"
#include "tic_stats_model.h"

namespace {

using namespace tic_selftest;

int failures = 0;
int checks = 0;

void check(bool condition, const char* what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL: %s\n", what);
  }
}

void check_equal(long long got, long long want, const char* what) {
  ++checks;
  if (got != want) {
    ++failures;
    std::printf("FAIL: %s: got %lld, want %lld\n", what, got, want);
  }
}

// Arithmetic helpers

void test_shifts_and_fields() {
  check_equal(tic::shift_right(-1, 8), -1, "floor of -1/256");
  check_equal(tic::shift_right(-256, 8), -1, "floor of -256/256");
  check_equal(tic::shift_right(-257, 8), -2, "floor of -257/256");
  check_equal(tic::shift_right(255, 8), 0, "floor of 255/256");
  check_equal(tic::sign_extend(0xFFFFFFFBu, 13), -5, "13-bit -5");
  check_equal(tic::sign_extend(0x1F07u, 13), -249, "13-bit 0x1F07");
  check_equal(tic::sign_extend(0x0FFFu, 13), 4095, "13-bit 4095");
  check_equal(tic::sign_extend(0x800u, 12), -2048, "12-bit 0x800");
  check_equal(tic::sign_extend(0x7FFu, 12), 2047, "12-bit 0x7FF");
}

void check_digits(int32_t value, const tic::BoothDigits& want,
                  const char* what) {
  ++checks;
  if (tic::booth_digits(value) != want) {
    ++failures;
    std::printf("FAIL: %s\n", what);
  }
}

void test_booth_digits() {
  // -331 is 10 1011 0101: B0 = 0+1-0, B1 = 0+1-0, B2 = 0+1-2, B3 = 1+0-2,
  // B4 = 1+0-2, and 1 + 4 - 16 - 64 - 256 = -331
  check_digits(-331, {1, 1, -1, -1, -1}, "Booth digits of -331");
  check_digits(331, {-1, -1, 1, 1, 1}, "Booth digits of 331");
  check_digits(511, {-1, 0, 0, 0, 2}, "Booth digits of 511");
  check_digits(-512, {0, 0, 0, 0, -2}, "Booth digits of -512");
  check_digits(250, {-2, -1, 0, 0, 1}, "Booth digits of 250");
  check_digits(-250, {-2, 2, 0, 0, -1}, "Booth digits of -250");
  check_digits(0, {0, 0, 0, 0, 0}, "Booth digits of 0");

  bool sums = true;
  bool bounded = true;
  for (int32_t v = -512; v <= 511; ++v) {
    const tic::BoothDigits digits = tic::booth_digits(v);
    int32_t sum = 0;
    for (int i = 0; i < tic::kBoothDigits; ++i) {
      sum += digits[i] << (2 * i);
      bounded = bounded && digits[i] >= -2 && digits[i] <= 2;
    }
    sums = sums && sum == v;
  }
  check(sums, "Booth digits sum back to every 10-bit value");
  check(bounded, "Booth digits within -2..2");

  // Every tap is the sum of its digits, twelve of them below 2^7
  bool taps = true;
  int low = 0;
  std::array<int32_t, tic::kDiffTaps> sum{};
  for (const tic::DiffDigit& digit : tic::kDiffDigit) {
    sum[digit.tap - 1] += digit.sign * (1 << digit.exponent);
    low += digit.exponent < 7;
  }
  for (int j = 0; j < tic::kDiffTaps; ++j) {
    taps = taps && sum[j] == tic::kDiffTap[j];
  }
  check(taps, "tap digits sum to the taps");
  check_equal(low, 12, "tap digits below 2^7");
}

void test_bypass_is_four_x() {
  bool exact_u = true;
  bool exact_y = true;
  for (int x = -2048; x <= 2047; ++x) {
    const int32_t u = tic::gain_stage(x, 0, 0);
    exact_u = exact_u && u == 16 * x && tic::gain_product(x, 0) == 0;
    for (int dr : {-2048, -1077, -1, 0, 1, 1078, 2047}) {
      exact_y = exact_y && tic::skew_stage(u, dr, 0) == 4 * x;
    }
  }
  check(exact_u, "zero gain and offset give u = 16x for every input code");
  check(exact_y, "zero coefficients give exactly 4x for every input code");
  check_equal(tic::skew_product(1078, 0), 0, "zero skew, no product");
}

void test_lane_examples() {
  // x = 1000, g = -1324 (ga = -331, digits 1, 1, -1, -1, -1). Rows:
  //   1000 >>> 8 = 3, 4000 >>> 8 = 15, (-1001 * 16) >>> 8 = -63,
  //   (-1001 * 64) >>> 8 = -251, top row -1000, so p = -1296
  // against the exact -1292.97.
  check_equal(tic::gain_product(1000, -331), -1296, "gain rows, x positive");
  // z = 64000 - 1296 - 0 + 3 = 62707, u = 15676, r = 122
  check_equal(tic::gain_stage(1000, 0, -1324), 15676, "u positive example");
  check_equal(tic::diff_input(15676), 122, "r positive example");
  // With o = 64: z = 62643, u = 15660, y = (250560 + 33) >>> 6 = 3915
  check_equal(tic::gain_stage(1000, 64, -1324), 15660, "u with offset");
  check_equal(tic::skew_stage(15660, 0, 0), 3915, "y positive example");

  // x = -1000, g = 1324 (ga = 331, digits -1, -1, 1, 1, 1). Rows:
  //   999 >>> 8 = 3, 3996 >>> 8 = 15, -16000 >>> 8 = -63,
  //   -64000 >>> 8 = -250, top row -1000, so p = -1295
  check_equal(tic::gain_product(-1000, 331), -1295, "gain rows, x negative");
  // o = -64: z = -64000 - 1295 + 64 + 3 = -65228, u = -16307, r = -128,
  // y = (-260912 + 33) >>> 6 = -4077
  check_equal(tic::gain_stage(-1000, -64, 1324), -16307, "u negative example");
  check_equal(tic::diff_input(-16307), -128, "r negative example");
  check_equal(tic::skew_stage(-16307, 0, 0), -4077, "y negative example");

  // The lane drops two gain bits: -1321 floors to -331, -1320 is -330
  check_equal(tic::gain_stage(1000, 64, -1321), 15660, "gain LSBs dropped");
  check_equal(tic::gain_stage(1000, 64, -1320), 15662, "next applied gain");

  // Invalid word, x = 0: only the one's complements of negative rows below
  // the cut are left. ga = -331 has two there, so p = -2 and o = 3 gives
  // z = -2, u = -1, r = -1. The short form (3 - o) >>> 9 would give 0.
  check_equal(tic::diff_input(tic::gain_stage(0, 3, -1324)), -1,
              "invalid word r, negative rows");
  check_equal(tic::diff_input(tic::gain_stage(0, 4095, 2047)), -8,
              "invalid word r for o = 4095");
  check_equal(tic::diff_input(tic::gain_stage(0, -4096, -2048)), 8,
              "invalid word r for o = -4096");
  check_equal(tic::diff_input(tic::gain_stage(0, 1, 0)), 0,
              "invalid word r for o = 1");

  // Skew product, t = 1000 (ta = 250, digits -2, -1, 0, 0, 1, negated
  // 2, 1, 0, 0, -1), dr = 300: 600 >>> 5 = 18, 1200 >>> 5 = 37, top row
  // 8 * -300, so q = -2345 against the exact -2343.75
  check_equal(tic::skew_product(300, 250), -2345, "skew rows, dr positive");
  // dr = -300: -600 >>> 5 = -19, -1200 >>> 5 = -38, + 2400
  check_equal(tic::skew_product(-300, 250), 2343, "skew rows, dr negative");
  // t = -1000 (ta = -250, negated digits 2, -2, 0, 0, 1): 600 >>> 5 = 18,
  // (-601 * 4) >>> 5 = -76, + 2400
  check_equal(tic::skew_product(300, -250), 2342, "skew rows, negative digit");
  // a = 16 * 15676 - 2345 + 33 = 248504, y = 3882
  check_equal(tic::skew_stage(15676, 300, 1000), 3882, "y skew example");
  check_equal(tic::skew_stage(15676, 300, 1003), 3882, "skew LSBs dropped");
  check_equal(tic::skew_stage(0, 300, -997), (2342 + 33) >> 6,
              "negative skew floors");
  check_equal(tic::skew_product(300, -251), 2352, "next applied skew");
}

void test_differentiator() {
  // A flat stream: each of the twelve low digits gives floor(c) +
  // floor(-c - 2^e/128) = -1, the digits at 2^7 and 2^8 -1 and -2, so
  // d = 16 - 15 = 1 for any level
  tic::DiffWindow window{};
  check_equal(tic::diff_sum(window), 1, "flat stream d");
  check_equal(tic::diff_output(window), 0, "flat stream dr");
  window.fill(100);
  check_equal(tic::diff_sum(window), 1, "flat stream at 100");
  window.fill(-271);
  check_equal(tic::diff_sum(window), 1, "flat stream at -271");

  // r[m+1] = 1 lifts the 2^8 digit of tap 1 from 0 - 2 to 2 - 2
  window = tic::DiffWindow{};
  window[tic::kDiffTaps + 1] = 1;
  check_equal(tic::diff_sum(window), 3, "unit step at m+1, d");
  check_equal(tic::diff_output(window), 1, "unit step at m+1, dr");
  window[tic::kDiffTaps + 1] = 0;
  window[tic::kDiffTaps - 1] = 1;
  check_equal(tic::diff_sum(window), -1, "unit step at m-1, d");
  check_equal(tic::diff_output(window), -1, "unit step at m-1, dr");

  // Column example: r[m-4] = 5. The -2^5 digit of tap 4 adds
  // (5 * 32) >>> 7 + (-1 * 32) >>> 7 = 1 - 1 instead of 0 - 1, and the
  // -2^2 digit 20 >>> 7 - 1 = -1 as before
  window = tic::DiffWindow{};
  window[tic::kDiffTaps - 4] = 5;
  check_equal(tic::diff_sum(window), 2, "tap 4 column example");
  // r[m-4] = 3, r[m+4] = -2: both digits of tap 4 give 0 + (1 * 2^e) >>> 7
  window[tic::kDiffTaps - 4] = 3;
  window[tic::kDiffTaps + 4] = -2;
  check_equal(tic::diff_sum(window), 3, "tap 4 both sides");

  // Ramp of 10 per sample. Digit by digit: 38, 0 | -41, 4, -2 | 29 |
  // -21, -4 | 12, 2 | -8, -2 | 4 | -2, sum 9, so d = 25 and dr = 12
  // (the exact sum over 128 is 266 * 10 / 128 = 20.8)
  for (int i = 0; i < static_cast<int>(window.size()); ++i) {
    window[i] = 10 * (i - tic::kDiffTaps);
  }
  check_equal(tic::diff_sum(window), 25, "ramp of 10 per sample");
  check_equal(tic::diff_output(window), 12, "ramp of 10 per sample, dr");
  for (int i = 0; i < static_cast<int>(window.size()); ++i) {
    window[i] = -10 * (i - tic::kDiffTaps);
  }
  check_equal(tic::diff_sum(window), -23, "ramp of -10 per sample");
}

void test_saturation_and_widths() {
  // Largest positive: x = 2047, g = 2047 (ga = 511, digits -1, 0, 0, 0, 2),
  // o = -4096. p = (-2048 >>> 8) + 2 * 2047 = 4086,
  // z = 131008 + 4086 + 4096 + 3 = 139193, u = 34798, r = 271
  check_equal(tic::gain_product(2047, 511), 4086, "p at the positive end");
  const int32_t u_max = tic::gain_stage(2047, -4096, 2047);
  check_equal(u_max, 34798, "u at the positive end");
  check_equal(tic::diff_input(u_max), 271, "r at the positive end");
  check_equal(tic::skew_stage(u_max, 0, 0), 8191, "y saturates high");

  // Largest negative: x = -2048, g = 2047, o = 4095. p = (2047 >>> 8) -
  // 4096 = -4089, z = -131072 - 4089 - 4095 + 3 = -139253, u = -34814
  check_equal(tic::gain_product(-2048, 511), -4089, "p at the negative end");
  const int32_t u_min = tic::gain_stage(-2048, 4095, 2047);
  check_equal(u_min, -34814, "u at the negative end");
  check_equal(tic::diff_input(u_min), -272, "r at the negative end");
  check_equal(tic::skew_stage(u_min, 0, 0), -8192, "y saturates low");

  // Edges of the output range, y = (16u + 33) >>> 6
  check_equal(tic::skew_stage(32761, 0, 0), 8190, "y below the top");
  check_equal(tic::skew_stage(32762, 0, 0), 8191, "y at the top");
  check_equal(tic::skew_stage(32766, 0, 0), 8191, "y clamped from 8192");
  check_equal(tic::skew_stage(-32766, 0, 0), -8191, "y above the bottom");
  check_equal(tic::skew_stage(-32767, 0, 0), -8192, "y at the bottom");
  check_equal(tic::skew_stage(-32771, 0, 0), -8192, "y clamped from -8193");

  // Skew term alone, t = -2048 (ta = -512, negated top digit 2):
  // q = 16 * 1023 = 16368, (16368 + 33) >>> 6 = 256
  check_equal(tic::skew_stage(0, 1023, -2048), 256, "skew term alone");
  check_equal(tic::skew_stage(0, -1024, -2048), -256,
              "skew term alone, negative");
  check_equal(tic::skew_stage(32000, 1023, -2048), 8191,
              "skew term saturates");

  // Steepest window: r at 271 and -272 against the sign of each tap. Its
  // low digits give 2 * floor(271 * 2^e / 128) and the +2^4 digit of tap 2
  // -68, 2140 in all, so d = 2156. Mirrored it is 16 - 2170.
  check(u_max < (1 << 16) && u_min >= -(1 << 16), "u fits 17 bits");
  tic::DiffWindow worst{};
  tic::DiffWindow mirrored{};
  for (int j = 1; j <= tic::kDiffTaps; ++j) {
    const bool positive = tic::kDiffTap[j - 1] > 0;
    worst[tic::kDiffTaps + j] = tic::diff_input(positive ? u_max : u_min);
    worst[tic::kDiffTaps - j] = tic::diff_input(positive ? u_min : u_max);
    mirrored[tic::kDiffTaps + j] = worst[tic::kDiffTaps - j];
    mirrored[tic::kDiffTaps - j] = worst[tic::kDiffTaps + j];
  }
  const int32_t d_max = tic::diff_sum(worst);
  const int32_t d_min = tic::diff_sum(mirrored);
  check_equal(d_max, 2156, "d at the steepest window");
  check_equal(d_min, -2154, "d at the mirrored window");
  check(d_max < 4096 && d_min >= -4096, "d fits 13 bits");
  const int32_t dr_max = tic::diff_output(worst);
  const int32_t dr_min = tic::diff_output(mirrored);
  check_equal(dr_max, 1078, "dr at the steepest window");
  check_equal(dr_min, -1077, "dr at the mirrored window");

  // Skew product at the range ends: t = -2048 puts 8 * 2 * dr in q, and
  // t = 2047 (negated digits 1, 0, 0, 0, -2) 1078 >>> 5 - 16 * 1078
  check_equal(tic::skew_product(dr_max, -512), 17248, "q at the top");
  check_equal(tic::skew_product(dr_min, -512), -17232, "q at the bottom");
  check_equal(tic::skew_product(dr_max, 511), -17215, "q, positive skew");
  bool fits = true;
  for (int32_t dr : {dr_max, dr_min}) {
    for (int32_t ta : {-512, 511}) {
      const int64_t q = tic::skew_product(dr, ta);
      fits = fits && q < (1 << 15) && q >= -(1 << 15);
      for (int32_t u : {u_max, u_min}) {
        const int64_t a = int64_t{16} * u + q + tic::kOutBias;
        fits = fits && a < (1 << 20) && a >= -(1 << 20);
      }
    }
  }
  check(fits, "q fits 16 bits and a 21 bits at the range ends");
}

// Bit-serial CRC-32, no reflection, kept apart from the model's own
uint32_t serial_crc(const std::vector<bool>& bits) {
  uint32_t reg = 0xFFFFFFFFu;
  for (bool bit : bits) {
    const bool top = reg & 0x80000000u;
    reg <<= 1;
    if (top != bit) reg ^= 0x04C11DB7u;
  }
  return reg;
}

void push_bits(std::vector<bool>& bits, uint32_t value, int width) {
  for (int i = width - 1; i >= 0; --i) bits.push_back((value >> i) & 1u);
}

void test_crc() {
  std::vector<bool> bits;
  for (char c : std::string("123456789")) push_bits(bits, c, 8);
  check_equal(serial_crc(bits), 0x0376E6E7u, "serial CRC check value");

  // All-zero bank: the CRC of 96 zero bytes
  bits.assign(96 * 8, false);
  check_equal(tic::bank_crc(CoefSet{}), serial_crc(bits), "zero bank CRC");
  check_equal(tic::bank_crc(CoefSet{}), 0x8A59D0A2u, "zero bank CRC value");

  // Field ends and negative values, sign-extended to 16 bits by hand
  CoefSet set;
  set.offset = {-5, 4095, -4096, 0, -800, -700, -600, -500,
                -400, -300, -200, -100, 0, 100, 200, 300};
  set.gain = {-1, 2047, -2048, 0, -37, -74, -111, -148,
              -185, -222, -259, -296, -333, -370, -407, -444};
  set.skew = {-2048, 1, 2047, -170, -141, -112, -83, -54,
              -25, 4, 33, 62, 91, 120, 149, 178};
  bits.clear();
  for (const auto* field : {&set.offset, &set.gain, &set.skew}) {
    for (int32_t value : *field) {
      push_bits(bits, static_cast<uint32_t>(value) & 0xFFFFu, 16);
    }
  }
  check_equal(tic::bank_crc(set), serial_crc(bits), "mixed bank CRC");
  check_equal(tic::bank_crc(set), 0xD7C5A93Bu, "mixed bank CRC value");
  check_equal(tic::crc_word(tic::kOffset, -5), 0xFFFB, "offset -5 word");
  check_equal(tic::crc_word(tic::kGain, -2048), 0xF800, "gain -2048 word");
}

// Sine integral by its power series, adequate up to x of about 25
double sine_integral(double x) {
  long double term = x;
  long double sum = x;
  for (int n = 1; n < 60; ++n) {
    term *= -static_cast<long double>(x) * x / ((2.0L * n) * (2.0L * n + 1));
    sum += term / (2 * n + 1);
  }
  return static_cast<double>(sum);
}

void test_diff_gain() {
  // D(w) stays positive over the band, so the mean of D(w)/w has the
  // closed form 2 sum(h_j (Si(j w2) - Si(j w1))) / (w2 - w1).
  const double pi = std::acos(-1.0);
  const double w1 = 2 * pi * 0.02;
  const double w2 = 2 * pi * 0.40;
  double lowest = 1e9;
  double highest = 0;
  bool positive = true;
  for (int i = 0; i <= 1000; ++i) {
    const double w = w1 + (w2 - w1) * i / 1000;
    double response = 0;
    for (int j = 1; j <= tic::kDiffTaps; ++j) {
      response += 2 * tic::kDiffTap[j - 1] * std::sin(j * w);
    }
    positive = positive && response > 0;
    lowest = std::fmin(lowest, response / (w * 256));
    highest = std::fmax(highest, response / (w * 256));
  }
  check(positive, "differentiator response positive over the band");

  double closed = 0;
  for (int j = 1; j <= tic::kDiffTaps; ++j) {
    closed += 2 * tic::kDiffTap[j - 1] *
              (sine_integral(j * w2) - sine_integral(j * w1));
  }
  closed /= 256 * (w2 - w1);

  const double k = tic::diff_gain_k();
  check(std::fabs(k - 1.0411) < 5e-5, "K equals 1.0411");
  check(std::fabs(closed - 1.0395) < 5e-5, "band mean of the gain is 1.0395");

  // Minimax: a step either way in K raises the largest weighted error
  const double error = tic::diff_gain_weighted_error(k);
  check(error < 0.01615, "weighted error within 0.0161");
  check(tic::diff_gain_weighted_error(k * 1.0001) > error &&
            tic::diff_gain_weighted_error(k * 0.9999) > error,
        "K is the minimax of the weighted error");

  // Gain from 0.72 percent under K to 0.67 percent over it, two places
  check(1 - lowest / k < 0.00725 && highest / k - 1 < 0.00675,
        "gain between -0.72 and +0.67 percent of K");
}

// Port-level tests

void test_reset_values() {
  Bench bench;
  bench.reset();
  struct Expect {
    uint32_t addr;
    uint32_t value;
  };
  const Expect table[] = {
      {0x000, 0x54494310}, {0x004, 0}, {0x008, 0}, {0x00C, 0},
      {0x010, 0}, {0x014, 0}, {0x018, 0}, {0x01C, 0},
      {0x020, 12 | (7 << 8)}, {0x024, 1 | (6 << 8) | (4 << 16)},
      {0x028, 1 | (7 << 8) | (4 << 16)}, {0x02C, 1 | (7 << 8) | (4 << 16)},
      {0x030, 1024}, {0x034, 1024}, {0x038, 1024}, {0x040, 1920},
      {0x044, 4096}, {0x048, 2},
      {0x04C, 3 | (6 << 8) | (8 << 16) | (2 << 24)},
      {0x050, 256 | (256 << 16)}, {0x054, 8192}, {0x058, 64 | (4 << 16)},
      {0x05C, 1024 | (8 << 16)}, {0x060, 0}, {0x064, 0}, {0x068, 0},
      {0x070, 0}, {0x074, 0}, {0x078, 0}, {0x13C, 0}, {0x2BC, 0},
  };
  for (const Expect& e : table) {
    const Transfer t = bench.read(e.addr);
    check(!t.error, "mapped register reads without error");
    check_equal(t.rdata, e.value, "reset value");
  }
  for (uint32_t addr : {0x03Cu, 0x06Cu, 0x07Cu, 0x0FCu, 0x1C0u, 0x2C0u,
                        0x558u, 0x5FCu, 0xFFCu}) {
    const Transfer t = bench.read(addr);
    check(t.error && t.rdata == 0, "unmapped read fails with zero data");
  }

  // Reads take one wait state, writes none
  const uint64_t read_setup = bench.now();
  check_equal(bench.read(0x000).done, read_setup + 2, "read wait state");
  const uint64_t write_setup = bench.now();
  check_equal(bench.write(0x014, 0).done, write_setup + 1, "write wait state");

  // Statistics window: read-only, cleared by the reset
  for (uint32_t addr : {0x400u, 0x4FCu, 0x500u, 0x53Cu, 0x540u, 0x554u}) {
    const Transfer t = bench.read(addr);
    check(!t.error && t.rdata == 0, "STAT_* reads zero without error");
    check(bench.write(addr, 0).error, "STAT_* write fails");
  }
  check(bench.write(0x000, 0).error, "ID write fails");
  check(bench.write(0x240, 1).error, "ACTIVE write fails");
  check(bench.write(0x100, 1).error, "SHADOW write outside FOREGROUND fails");
  check(bench.write(0x020, 11).error, "LOG_WINDOWS 11 fails");
  check(bench.write(0x020, 17).error, "LOG_WINDOWS 17 fails");
  check_equal(bench.read(0x020).rdata, 0x70C, "failed writes change nothing");
  check(!bench.write(0x020, 0x0316, 0x2).error, "LOOP_ENABLE byte alone");
  check_equal(bench.read(0x020).rdata, 0x30C, "UPDATE_CFG byte merge");
  check(!bench.write(0x020, 0xFFFFF710).error, "LOG_WINDOWS 16 accepted");
  check_equal(bench.read(0x020).rdata, 0x710, "UPDATE_CFG defined bits");
  check(bench.write(kCmd, 0x3).error, "CMD with two bits fails");
  check(bench.write(kCmd, 0x1).error, "COMMIT outside FOREGROUND fails");
  check(!bench.write(kCmd, 0).error, "CMD of zero accepted");
  check(!bench.write(0x050, 0x12345678, 0x5).error, "HOLDOFF strobed write");
  check_equal(bench.read(0x050).rdata, 0x01340178, "HOLDOFF byte merge");
}

void test_latency_and_bypass_output() {
  Bench bench;
  bench.stimulus = [](uint64_t cycle) {
    Bench::Word word{};
    for (int k = 0; k < kLanes; ++k) {
      word[k] = static_cast<int32_t>((cycle * 97 + k * 211) % 4096) - 2048;
    }
    return word;
  };
  bench.reset();
  const uint64_t first = bench.now();
  bench.idle(20);
  for (uint64_t c = first; c < first + 6; ++c) {
    check(!bench.log.at(c).out_valid, "no valid output before the latency");
  }
  bool exact = true;
  for (uint64_t c = first; c + 6 < bench.now(); ++c) {
    for (int k = 0; k < kLanes; ++k) {
      exact = exact && bench.log.at(c + 6).out_valid &&
              bench.log.at(c + 6).out[k] == 4 * bench.inputs[c][k];
    }
  }
  check(exact, "zero bank gives 4x six cycles later");
}

void test_commit_and_bypass() {
  Bench bench;
  bench.stimulus = tone;
  bench.reset();
  check(!bench.write(kModeReq, 3).error, "MODE_REQ FOREGROUND");
  bench.idle(2);
  check_equal(bench.model.mode(), 3, "FOREGROUND in force");

  // Strobed sign-extended shadow write: -5, then byte 0 replaced by 0x07
  bench.write(0x100, 0xFFFFFFFBu);
  check_equal(bench.read(0x100).rdata, 0xFFFFFFFBu, "shadow reads -5");
  bench.write(0x100, 0x00000007u, 0x1);
  check_equal(bench.model.shadow(tic::kOffset, 0), -249, "strobed merge");

  const CoefSet set = test_set(1);
  load_shadow(bench, set);
  const uint64_t a = bench.write(kCmd, 1).done;
  const Transfer held = bench.write(0x104, 5);
  check_equal(held.done, a + 5, "shadow write held to a+5");
  bench.idle(20);
  check_equal(bench.model.active(tic::kSkew, 3), set.skew[3], "skew committed");

  const Schedule committed = {
      [&](uint64_t n) { return n <= a ? CoefSet{} : set; },
      [&](uint64_t n) { return n <= a ? CoefSet{} : set; }};
  check(outputs_match(bench, committed, a - 3, a + 10),
        "outputs switch to the committed set between a+6 and a+7");

  // COMMIT_BUSY from a+1 to a+4, ACTIVE_OFFSET new from a+2, ACTIVE_SKEW
  // from a+5
  bench.write(0x108, 0x123);
  bench.write(0x188, 0x456);
  const uint64_t second = bench.write(kCmd, 1).done;
  for (int i = 0; i < 4; ++i) {
    const Transfer status = bench.read(kStatus);
    const bool busy = status.rdata & (1u << 2);
    check(busy == (status.done - 1 <= second + 4), "COMMIT_BUSY window");
  }
  const Transfer early_offset = bench.read(0x208);
  check_equal(early_offset.done, second + 15, "bench timing");
  check_equal(early_offset.rdata, 0x123, "ACTIVE_OFFSET after commit");
  check_equal(bench.model.active(tic::kSkew, 2), 0x456, "ACTIVE_SKEW");
  bench.idle(20);

  // BYPASS from the end of b-1, outputs from b+5 use zero coefficients
  const uint64_t request = bench.write(kModeReq, 2).done;
  const uint64_t b = request + 2;
  bench.idle(20);
  check_equal(bench.model.mode(), 2, "BYPASS in force");
  CoefSet updated = set;
  updated.offset[1] = 5;
  updated.offset[2] = 0x123;
  updated.skew[2] = 0x456;
  const Schedule bypass = {
      [&](uint64_t n) { return n + 1 < b ? updated : CoefSet{}; },
      [&](uint64_t n) { return n + 1 < b ? updated : CoefSet{}; }};
  check(outputs_match(bench, bypass, b - 6, b + 10),
        "outputs switch to bypass at b+5");
  check_equal(bench.read(0x204).rdata, 5, "ACTIVE kept in BYPASS");
}

void test_invalid_words() {
  Bench bench;
  bench.stimulus = tone;
  bench.valid = [](uint64_t cycle) {
    return cycle % 7 != 3 && cycle % 11 != 5;
  };
  bench.reset();
  bench.write(kModeReq, 3);
  bench.idle(2);
  const CoefSet set = test_set(3);
  load_shadow(bench, set);
  const uint64_t a = bench.write(kCmd, 1).done;
  bench.idle(60);
  const Schedule committed = {[&](uint64_t) { return set; },
                              [&](uint64_t) { return set; }};
  check(outputs_match(bench, committed, a + 1, a + 50),
        "invalid words give zero, neighbours see their offset");
}

void test_restore_and_snapshot() {
  Bench bench;
  bench.reset();
  bench.write(0x014, 1u << 8);
  bench.write(kModeReq, 3);
  bench.idle(2);
  const CoefSet set = test_set(2);
  load_shadow(bench, set);

  // Mismatch: RESTORE_ERROR set at the end of a+49 and irq one cycle after
  // it shows. A W1C completing in the deciding cycle loses.
  bench.write(0x01C, tic::bank_crc(set) ^ 1u);
  const uint64_t a = bench.write(kCmd, 1u << 4).done;
  bench.idle(47);
  check_equal(bench.write(0x010, 1u << 8).done, a + 49, "W1C in a+49");
  check_equal(bench.read(0x010).rdata, 1u << 8, "event wins over W1C");
  check(!bench.log.at(a + 50).irq && bench.log.at(a + 51).irq,
        "irq rises in a+51");
  bench.write(0x010, 1u << 8);
  check_equal(bench.read(0x010).rdata, 0, "W1C clears RESTORE_ERROR");
  check_equal(bench.model.shadow(tic::kGain, 4), 0, "shadow reloaded");
  check(!bench.log.at(bench.now() - 1).irq, "irq follows the clear");

  // Match: restored set active from a+50, skews from a+53
  load_shadow(bench, set);
  bench.write(0x01C, tic::bank_crc(set));
  const uint64_t r = bench.write(kCmd, 1u << 4).done;
  const Transfer mode = bench.write(kModeReq, 3);
  check_equal(mode.done, r + 53, "MODE_REQ held through check and window");
  check_equal(bench.model.active(tic::kOffset, 7), set.offset[7], "restored");

  // Snapshot of the restored bank, then RELEASE
  // The reads take their data in a+4, a+7, ..., so one of them falls on a+52
  const uint64_t s = bench.write(kCmd, 1u << 2).done;
  bench.idle(2);
  uint64_t valid_from = 0;
  for (int i = 0; i < 60 && valid_from == 0; ++i) {
    const Transfer status = bench.read(kStatus);
    if (status.rdata & (1u << 5)) valid_from = status.done - 1;
    check(status.rdata & (1u << 4), "lock shows from a+2");
  }
  check(valid_from >= s + 49 && valid_from <= s + 52,
        "SNAP_VALID from a+49 to a+52");
  check_equal(bench.read(0x018).rdata, tic::bank_crc(set), "SNAP_CRC");
  check(bench.write(kCmd, 1).error, "COMMIT refused under the lock");
  check(bench.write(kCmd, 1u << 4).error, "RESTORE refused under the lock");
  check(bench.write(kCmd, 1u << 2).error, "SNAPSHOT refused under the lock");
  bench.write(kCmd, 1u << 3);
  check_equal(bench.read(kStatus).rdata & 0x30u, 0,
              "RELEASE clears lock and SNAP_VALID");

  // Soft reset under a fresh lock: shadow reloaded, lock gone, next
  // transfer with its usual timing
  bench.write(kCmd, 1u << 2);
  bench.write(0x100, 77);
  const uint64_t soft = bench.write(kCmd, 1u << 1).done;
  const Transfer after = bench.read(0x100);
  check_equal(after.done, soft + 3, "read after soft reset not held");
  check_equal(after.rdata, static_cast<uint32_t>(set.offset[0]),
              "soft reset reloads the shadow");
  check_equal(bench.read(kStatus).rdata, 3, "soft reset clears the lock");
}

// A SHADOW write with one of PSTRB[1:0] high merges through the read port
void test_merge_hold() {
  Bench bench;
  bench.reset();
  bench.write(kModeReq, 3);
  bench.idle(2);
  bench.write(0x140, 0x123);
  bench.write(0x144, 0x456);

  // The model's walk reads a+2 to a+49
  const uint64_t a = bench.write(kCmd, 1u << 2).done;
  check_equal(bench.write(0x148, 0x89AB, 0x3).done, a + 2, "PSTRB 0x3 not held");
  check_equal(bench.write(0x14C, 0x7FF, 0xC).done, a + 4, "PSTRB 0xC not held");
  check_equal(bench.write(0x140, 0xEF, 0x1).done, a + 50, "PSTRB 0x1 held");
  check_equal(bench.model.shadow(tic::kGain, 0), 0x1EF, "byte 0 merged");
  check_equal(bench.model.shadow(tic::kGain, 2), -1621, "bytes 0 and 1");
  check_equal(bench.model.shadow(tic::kGain, 3), 0, "upper bytes ignored");
  bench.idle(4);
  bench.write(kCmd, 1u << 3);

  const uint64_t b = bench.write(kCmd, 1u << 2).done;
  bench.idle(20);
  check_equal(bench.write(0x144, 0x0700, 0x2).done, b + 50, "PSTRB 0x2 held");
  check_equal(bench.model.shadow(tic::kGain, 1), 0x756, "byte 1 merged");
  bench.idle(4);
  bench.write(kCmd, 1u << 3);

  // Bounded from a+1 to a+3 and from a+49 to a+51
  const uint64_t c = bench.write(kCmd, 1u << 2).done;
  bool bounded = true;
  for (uint64_t cycle = c + 1; cycle <= c + 53; ++cycle) {
    const uint64_t age = cycle - c;
    bounded = bounded && bench.model.port_bounded() ==
                             (age <= 3 || (age >= 49 && age <= 51));
    bench.step();
  }
  check(bounded, "bounded port cycles");
  bench.write(kCmd, 1u << 3);

  // A failed restore reloads the shadow before the held write merges
  CoefSet shadow;
  for (int k = 0; k < kLanes; ++k) {
    shadow.gain[k] = bench.model.shadow(tic::kGain, k);
    shadow.skew[k] = bench.model.shadow(tic::kSkew, k);
    shadow.offset[k] = bench.model.shadow(tic::kOffset, k);
  }
  bench.write(0x01C, tic::bank_crc(shadow) ^ 1u);
  const uint64_t r = bench.write(kCmd, 1u << 4).done;
  check_equal(bench.write(0x140, 0x0300, 0x2).done, r + 50,
              "restore check holds the merge");
  check_equal(bench.model.shadow(tic::kGain, 0), 0x300,
              "merged into the reloaded value");
}


// Capture schedule and statistics

void test_capture_lfsr() {
  // First step from the seed by hand: b = s[22] ^ s[17] = 1 ^ 1
  check_equal(tic::capture_lfsr_step(0x5A5A5Au), 0x34B4B4u,
              "one step from the seed");

  // States after each candidate's five steps, and the spacing they give
  const uint32_t states[] = {0x4B4B44u, 0x696888u, 0x2D1111u, 0x222223u};
  const uint64_t spacings[] = {36, 40, 49, 35};
  uint32_t state = tic::kCaptureSeed;
  for (int candidate = 0; candidate < 4; ++candidate) {
    for (int step = 0; step < 5; ++step) state = tic::capture_lfsr_step(state);
    check_equal(state, states[candidate], "LFSR state after a candidate");
    check_equal(32 + (state & 31u), spacings[candidate], "candidate spacing");
  }

  // x^23 + x^18 + 1 is primitive, so the seed comes back after 2^23 - 1 steps
  state = tic::kCaptureSeed;
  uint64_t period = 0;
  do {
    state = tic::capture_lfsr_step(state);
    ++period;
  } while (state != tic::kCaptureSeed && period < (1u << 23));
  check_equal(period, (1 << 23) - 1, "LFSR period");
}

void test_tap_and_level() {
  check_equal(tic::tap_sample(8191), 4095, "tap of the largest output");
  check_equal(tic::tap_sample(-8192), -4095, "tap of -8192 clamps to -4095");
  check_equal(tic::tap_sample(-8190), -4095, "tap of -8190");
  check_equal(tic::tap_sample(-3), -2, "tap floors");
  check_equal(tic::tap_sample(3), 1, "tap floors, positive");
  check_equal(tic::window_level(1920), 3840, "level at the reset QUAL_LEVEL");
  check_equal(tic::window_level(2047), 4094, "level just below the limit");
  check_equal(tic::window_level(2048), 4095, "level clamped to 4095");
  check_equal(tic::window_level(4095), 4095, "level at the largest QUAL_LEVEL");
  check_equal(tic::level_saturate(3841, 3840), 3840, "saturated high");
  check_equal(tic::level_saturate(-4095, 3840), -3840, "saturated low");
  check_equal(tic::level_saturate(-3840, 3840), -3840, "at the level");
  check_equal(tic::level_saturate(77, 0), 0, "level zero");
}

void test_window_products() {
  // v = 1..16 and v[16] = -3: P[l] = (l+1)^2, R[l] = (l+1)(l+2), R[15] = -48
  tic::StatSums sums;
  tic::WindowSamples v{};
  for (int k = 0; k < 16; ++k) v[k] = k + 1;
  v[16] = -3;
  tic::add_window(sums, v);
  tic::add_window(sums, v);
  check_equal(sums.windows, 2, "two windows");
  check_equal(sums.power[0], 2, "P[0]");
  check_equal(sums.power[15], 512, "P[15]");
  check_equal(sums.pair[6], 2 * 7 * 8, "R[6]");
  check_equal(sums.pair[15], -96, "R[15] takes lane 0 of the next word");

  // Register fields
  sums.power[3] = 0x123456789Aull;
  sums.pair[3] = -5;
  sums.pair[4] = -(int64_t{1} << 40);
  sums.lane_sum[2] = -7;
  sums.block_sum = -1;
  sums.block_square = 0xABCDEF0123ull;
  uint32_t value = 0;
  tic::stat_register(sums, 0x430, &value);
  check_equal(value, 0x3456789A, "STAT_P_LOW[3]");
  tic::stat_register(sums, 0x434, &value);
  check_equal(value, 0x12, "STAT_P_HIGH[3]");
  tic::stat_register(sums, 0x438, &value);
  check_equal(value, 0xFFFFFFFB, "STAT_R_LOW[3]");
  tic::stat_register(sums, 0x43C, &value);
  check_equal(value, 0xFFFFFFFF, "STAT_R_HIGH[3] of -5");
  tic::stat_register(sums, 0x44C, &value);
  check_equal(value, 0xFFFFFF00, "STAT_R_HIGH[4] of -2^40");
  tic::stat_register(sums, 0x508, &value);
  check_equal(value, 0xFFFFFFF9, "STAT_M[2]");
  tic::stat_register(sums, 0x54C, &value);
  check_equal(value, 0xFFFFFFFF, "STAT_CONC_SUM");
  tic::stat_register(sums, 0x550, &value);
  check_equal(value, 0xCDEF0123, "STAT_CONC_SQ_LOW");
  tic::stat_register(sums, 0x554, &value);
  check_equal(value, 0xB, "STAT_CONC_SQ_HIGH keeps bits 35:32");
  check(!tic::stat_register(sums, 0x558, &value),
        "0x558 is outside the window");
}

// A constant word in TRACK, so every sum is a count times a product
void test_statistics_constant_word() {
  Bench bench;
  Bench::Word word{};
  for (int k = 0; k < kLanes; ++k) word[k] = 100 * (k - 8);
  word[15] = 2047;  // raw clip code, tap 4094 above the level 3840
  bench.stimulus = [&](uint64_t) { return word; };
  bench.reset();
  bench.write(0x050, 0);  // HOLDOFF
  bench.in.rx_window = true;
  bench.idle(3);
  const uint64_t a = bench.write(kModeReq, 1).done;
  const uint64_t c0 = a + 3;
  bench.idle(1);
  check_equal(bench.model.statistics().first_candidate(), c0,
              "first candidate at r + 2");

  // Close the receive window at g: the last qualified word is g - 2
  const uint64_t g = c0 + 3000;
  bench.idle(static_cast<int>(g - bench.now()));
  bench.in.rx_window = false;
  bench.idle(100);

  // Candidates from c0 whose word n + 1 is still qualified
  uint64_t windows = 0;
  uint32_t state = tic::kCaptureSeed;
  for (uint64_t n = c0; n + 1 <= g - 2;) {
    ++windows;
    for (int step = 0; step < 5; ++step) state = tic::capture_lfsr_step(state);
    n += 32 + (state & 31u);
  }
  const int64_t count = static_cast<int64_t>(g - 1 - c0);
  std::array<int64_t, kLanes + 1> v{};
  for (int k = 0; k < kLanes; ++k) v[k] = 2 * word[k];
  v[15] = 3840;
  v[16] = v[0];
  const int64_t tap15 = 4094;
  const int64_t blocks = count / 64;
  const int64_t average = -100;  // (64 * (-1600 + 1400)) >>> 7

  auto read = [&](uint32_t addr) { return bench.read(addr).rdata; };
  auto low = [](int64_t x) { return static_cast<uint32_t>(x); };
  auto high = [](int64_t x) {
    return static_cast<uint32_t>(static_cast<int32_t>(x >> 32));
  };
  check_equal(read(0x074), windows, "WINDOW_COUNT of the constant word");
  bool sums_ok = true;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t p = static_cast<int64_t>(windows) * v[k] * v[k];
    const int64_t r = static_cast<int64_t>(windows) * v[k] * v[k + 1];
    const int64_t m = count * (k == 15 ? tap15 : v[k]);
    const uint32_t base = 0x400 + 16 * k;
    sums_ok = sums_ok && read(base) == low(p) &&
              read(base + 4) == (high(p) & 0xFFu) && read(base + 8) == low(r) &&
              read(base + 12) == high(r) && read(0x500 + 4 * k) == low(m);
  }
  check(sums_ok, "P, R and M of the constant word");
  check_equal(read(0x540), count, "STAT_COUNT");
  check_equal(read(0x544), windows, "STAT_CLIP counts every window");
  check_equal(read(0x548), blocks, "STAT_CONC_BLOCKS");
  check_equal(static_cast<int32_t>(read(0x54C)), blocks * average,
              "STAT_CONC_SUM");
  check_equal(read(0x550), blocks * average * average, "STAT_CONC_SQ_LOW");

  // STAT_P and STAT_R wait two cycles when the lane RAM port is free, the
  // other statistics one like every read
  const uint64_t setup = bench.now();
  check_equal(bench.read(0x408).done - setup, 3,
              "STAT_R read with two wait states");
  const uint64_t lane_sum_setup = bench.now();
  check_equal(bench.read(0x500).done - lane_sum_setup, 2,
              "STAT_M read with one wait state");
  check(bench.write(0x400, 1).error, "STAT_P is read-only");

  // A soft reset in TRACK clears the sums and restarts the schedule
  bench.in.rx_window = true;
  const uint64_t soft = bench.write(kCmd, 1u << 1).done;
  bench.idle(1);
  check_equal(bench.model.statistics().first_candidate(), soft + 3,
              "first candidate after a soft reset");
  check_equal(read(0x074), 0, "WINDOW_COUNT after a soft reset");
  check_equal(read(0x540), 0, "STAT_COUNT after a soft reset");
  bench.idle(200);
  check_equal(bench.model.statistics().last_candidate(),
              soft + 3 + 36 + 40 + 49 + 35, "schedule restarts from the seed");

  // WINDOW_COUNT is fixed once the last window has settled
  const tic::Statistics& stats = bench.model.statistics();
  const uint64_t settled = stats.last_window() + tic::kWindowDelay;
  if (bench.now() < settled) bench.idle(static_cast<int>(settled - bench.now()));
  check(stats.exact(0x074, bench.now()), "WINDOW_COUNT fixed between windows");

  // Leaving TRACK at the end of a candidate's cycle keeps its window, and
  // the sums then hold
  const uint32_t before = stats.window_count();
  const uint64_t next = stats.next_candidate();
  bench.idle(static_cast<int>(next - 2 - bench.now()));
  const uint64_t leave = bench.write(kModeReq, 0).done;
  check_equal(leave + 1, next, "TRACK left at the end of the candidate");
  bench.idle(100);
  check(stats.exact(0x074, bench.now() - 50), "WINDOW_COUNT fixed after leaving");
  check_equal(read(0x074), before + 1, "window at the last word still counted");
  check_equal(stats.last_candidate(), next, "no candidate after the last word");
  const uint32_t held_count = read(0x540);
  bench.idle(300);
  check_equal(read(0x540), held_count, "STAT_COUNT holds outside TRACK");

  // Leaving one cycle before a candidate passes it over
  const uint64_t entered = bench.write(kModeReq, 1).done;
  bench.idle(1);
  check_equal(stats.first_candidate(), entered + 3, "first candidate on re-entry");
  check_equal(read(0x074), 0, "WINDOW_COUNT cleared on re-entry");
  const uint64_t taken = stats.candidates();
  while (stats.candidates() < taken + 2) bench.idle(1);
  const uint64_t pending = stats.next_candidate();
  bench.idle(static_cast<int>(pending - 3 - bench.now()));
  const uint64_t early = bench.write(kModeReq, 0).done;
  check_equal(early + 2, pending, "TRACK left the cycle before a candidate");
  bench.idle(100);
  check(stats.last_candidate() < pending, "candidate after the last word passed over");
  check(stats.exact(0x540, bench.now() - 50), "sums fixed after the second leave");
}


// Loop engine

void test_lead_and_mantissas() {
  check_equal(tic::bits(0), 0, "bits(0)");
  check_equal(tic::bits((1 << 14) - 1), 14, "bits(2^14 - 1)");
  check_equal(tic::bits(1 << 14), 15, "bits(2^14)");
  check_equal(tic::lead(0), 0, "lead(0)");
  check_equal(tic::lead(1), 0, "lead(1)");
  check_equal(tic::lead(3), 1, "lead(3)");
  check_equal(tic::lead(1 << 18), 18, "lead(2^18)");
  check_equal(static_cast<long long>(tic::mag(-1)), 0, "mag(-1)");
  check_equal(static_cast<long long>(tic::mag(-5)), 4, "mag(-5)");
  check_equal(static_cast<long long>(tic::mag(5)), 5, "mag(5)");
  check_equal(static_cast<long long>(tic::shift_signed(-5, 1)), -3, "-5 >>> 1");
  check_equal(static_cast<long long>(tic::shift_signed(-5, -2)), -20, "-5 shifted by -2");
  check_equal(static_cast<long long>(tic::shift_word(-5, 1)), -3, "sh(-5, 1)");
  check_equal(static_cast<long long>(tic::shift_word(3, -2)), 12, "sh(3, -2)");
  check_equal(static_cast<long long>(tic::shift_word(1 << 18, -1)), (1 << 19) - 1,
              "sh(2^18, -1) saturates");
  check_equal(static_cast<long long>(tic::shift_word(-(1 << 18), -1)), -(1 << 19),
              "sh(-2^18, -1) exact");
  check_equal(static_cast<long long>(tic::shift_word(-(1 << 18) - 1, -1)), -(1 << 19),
              "sh(-2^18 - 1, -1) saturates");
  check_equal(static_cast<long long>(tic::shift_word(-3, -40)), -(1 << 19), "sh(-3, -40)");

  // P = 2^21 and R = -2^20 - 1: the OR 2^21 | 2^20 has 22 bits, e = 8,
  // p = 2^13, r = floor(-4096.004) = -4097, SP = 2^17, SR = -65552.
  // M[3] = 2^14 has 15 bits, f = 1, m[3] = 2^13, m[0] = floor(-3 / 2) = -2,
  // SM = 8190, Dm[3] = 131072 - 8190, Dm[0] = -32 - 8190.
  tic::StatSums sums;
  sums.power.fill(1u << 21);
  sums.pair.fill(-(int64_t{1} << 20) - 1);
  sums.lane_sum[3] = 1 << 14;
  sums.lane_sum[0] = -3;
  tic::Mantissas m = tic::mantissas(sums);
  check_equal(m.e, 8, "e of P = 2^21, R = -2^20 - 1");
  check_equal(static_cast<long long>(m.p[7]), 1 << 13, "p");
  check_equal(static_cast<long long>(m.r[7]), -4097, "r floors");
  check_equal(static_cast<long long>(m.sp), 1 << 17, "SP");
  check_equal(static_cast<long long>(m.sr), -65552, "SR");
  check_equal(m.f, 1, "f of M = 2^14");
  check_equal(static_cast<long long>(m.m[0]), -2, "m floors");
  check_equal(static_cast<long long>(m.sm), 8190, "SM");
  check_equal(static_cast<long long>(m.dm(3)), 122882, "Dm[3]");
  check_equal(static_cast<long long>(m.dm(0)), -8222, "Dm[0]");

  // R = -2^14 has mag 2^14 - 1, so the class keeps e = 0 and r = -2^14
  sums = tic::StatSums{};
  sums.pair[2] = -(1 << 14);
  m = tic::mantissas(sums);
  check_equal(m.e, 0, "e of R = -2^14");
  check_equal(static_cast<long long>(m.r[2]), -(1 << 14), "r = -2^14 unshifted");

  // P = 2^40 - 1 has 40 bits, e = 26, p = 2^14 - 1 and SP = 2^18 - 16
  sums.power.fill((uint64_t{1} << 40) - 1);
  m = tic::mantissas(sums);
  check_equal(m.e, 26, "e of a 40-bit P");
  check_equal(static_cast<long long>(m.sp), (1 << 18) - 16, "SP at its largest");
}

// Second implementation of the update arithmetic, written from the formulas
// with divisions, maxima and comparisons in place of shifts and ORs
namespace independent {

using Big = __int128;

Big power_of_two(int k) {
  Big value = 1;
  for (int i = 0; i < k; ++i) value *= 2;
  return value;
}

Big floor_div(Big x, Big y) {
  Big q = x / y;
  if (x % y != 0 && (x < 0) != (y < 0)) --q;
  return q;
}

int width(Big x) {
  int n = 0;
  while (x >= power_of_two(n)) ++n;
  return n;
}

int leading(Big x) { return x >= 1 ? width(x) - 1 : 0; }
Big magnitude(Big x) { return x < 0 ? -x - 1 : x; }
Big clamp_bits(Big x, int width) {
  return std::min(std::max(x, -power_of_two(width - 1)), power_of_two(width - 1) - 1);
}
Big word(Big x) { return clamp_bits(x, 20); }

Big sh(Big x, int k, int width = 20) {
  if (k >= 0) return floor_div(x, power_of_two(std::min(k, 100)));
  return clamp_bits(x * power_of_two(std::min(-k, 70)), width);
}

struct Reduced {
  int e = 0, f = 0;
  Big p[16], r[16], m[16];
  Big sp = 0, sr = 0, sm = 0;
};

Reduced reduce(const tic::StatSums& s) {
  Reduced x;
  int products = 0, means = 0;
  for (int l = 0; l < 16; ++l) {
    products = std::max({products, width(s.power[l]), width(magnitude(s.pair[l]))});
    means = std::max(means, width(magnitude(s.lane_sum[l])));
  }
  x.e = std::max(0, products - 14);
  x.f = std::max(0, means - 14);
  for (int l = 0; l < 16; ++l) {
    x.p[l] = floor_div(s.power[l], power_of_two(x.e));
    x.r[l] = floor_div(s.pair[l], power_of_two(x.e));
    x.m[l] = floor_div(s.lane_sum[l], power_of_two(x.f));
    x.sp += x.p[l];
    x.sr += x.r[l];
    x.sm += x.m[l];
  }
  return x;
}

std::array<Big, 16> offset_errors(const tic::StatSums& s) {
  const Reduced x = reduce(s);
  std::array<Big, 16> n{};
  for (int l = 0; l < 16; ++l) n[l] = sh(16 * x.m[l] - x.sm, leading(s.count) - 1 - x.f);
  return n;
}

std::array<Big, 16> gain_errors(const tic::StatSums& s) {
  const Reduced x = reduce(s);
  std::array<Big, 16> n{};
  for (int l = 0; l < 16; ++l) n[l] = sh(x.sp - 16 * x.p[l], leading(x.sp) - 15);
  return n;
}

std::array<Big, 16> skew_errors(const tic::StatSums& s) {
  const Reduced x = reduce(s);
  const int k = std::max(0, width(x.sp) - 13);
  const Big a = floor_div(x.sp, power_of_two(k));
  const Big b = std::min(std::max(floor_div(x.sr, power_of_two(k)), Big{-8192}), Big{8191});
  int widest = 0;
  for (int l = 0; l < 16; ++l) {
    widest = std::max({widest, width(magnitude(16 * x.p[l] - x.sp)),
                       width(magnitude(16 * x.r[l] - x.sr))});
  }
  const int d = std::max(0, widest - 13);
  Big dp[16], dr[16];
  for (int l = 0; l < 16; ++l) {
    dp[l] = floor_div(16 * x.p[l] - x.sp, power_of_two(d));
    dr[l] = floor_div(16 * x.r[l] - x.sr, power_of_two(d));
  }
  const Big norm = a * floor_div(std::max(Big{0}, a - b), 2);
  const int sq = leading(norm) + k - d - 15;
  Big prefix[16] = {};
  for (int l = 0; l < 15; ++l) {
    const Big q = 2 * a * dr[l] - b * dp[l] - b * dp[l + 1];
    prefix[l + 1] = clamp_bits(prefix[l] + sh(q, sq - 4, 40), 40);
  }
  Big mean = 0;
  for (int l = 0; l < 16; ++l) mean += floor_div(prefix[l], 16);
  std::array<Big, 16> n{};
  for (int l = 0; l < 16; ++l) n[l] = word(floor_div(clamp_bits(mean - prefix[l], 40), 16));
  return n;
}

bool offset_test(const tic::StatSums& s, const tic::LaneValues& o) {
  const std::array<Big, 16> n = independent::offset_errors(s);
  const int kc = leading(s.count);
  const Big cm = kc >= 7 ? floor_div(s.count, power_of_two(kc - 7))
                         : Big{s.count} * power_of_two(7 - kc);
  Big total = 0;
  for (int l = 0; l < 16; ++l) total += o[l];
  const Big mo = floor_div(total, 16);
  for (int l = 0; l < 16; ++l) {
    const Big sum = floor_div(cm * (o[l] - mo), 128) + n[l];
    if ((sum < 0 ? -sum : sum) > 20 * cm) return true;
  }
  return false;
}

bool concentration_test(const tic::StatSums& s, int w, int conc_shift) {
  if (s.blocks != 1024) return false;
  const Reduced x = reduce(s);
  int h = std::max(0, width(floor_div(s.block_square, 1024)) - 18);
  if (h % 2 == 1) ++h;
  const Big bq = floor_div(s.block_square, power_of_two(10 + h));
  const Big bs = floor_div(floor_div(s.block_sum, 1024), power_of_two(h / 2));
  const Big v = bq - bs * bs;
  const int ex = std::max(0, x.e - 3);
  const Big difference = floor_div(s.power[0], power_of_two(ex)) +
                         floor_div(s.power[1], power_of_two(ex)) -
                         2 * floor_div(s.pair[0], power_of_two(ex));
  return v > sh(difference, w + conc_shift + h + 2 - ex);
}

std::array<uint32_t, 3> reasons(const tic::StatSums& s, int w, const tic::LoopConfig& c,
                                const tic::LaneValues& o) {
  const Reduced x = reduce(s);
  const bool clipping = s.clip > floor_div(power_of_two(w), power_of_two(c.clip_shift));
  const int k = x.e - w - 4;
  const Big scaled = k >= 0 ? floor_div(c.power_floor, power_of_two(k))
                            : Big{c.power_floor} * power_of_two(-k);
  const bool low_power = x.sp < std::min(scaled, power_of_two(19) - 1);
  const bool tone = independent::offset_test(s, o) ||
                    independent::concentration_test(s, w, static_cast<int>(c.conc_shift));
  bool spread = false;
  for (int l = 0; l < 16; ++l) {
    const Big limit = floor_div(x.sp, power_of_two(c.spread_shift));
    const Big dp = 16 * x.p[l] - x.sp;
    const Big dr = 16 * x.r[l] - x.sr;
    if ((dp < 0 ? -dp : dp) > limit || (dr < 0 ? -dr : dr) > limit) spread = true;
  }
  const bool nyquist = sh(x.sp + x.sr, -static_cast<int>(c.nyquist_shift)) < x.sp;
  const bool near_dc = sh(x.sp - x.sr, -static_cast<int>(c.dc_shift)) < x.sp;
  std::array<uint32_t, 3> out{};
  for (int loop = 0; loop < 3; ++loop) {
    const std::pair<bool, uint32_t> order[] = {
        {!((c.loop_enable >> loop) & 1u), 1},  {clipping, 4},
        {loop != 0 && low_power, 3},          {loop == 0 && tone, 5},
        {loop != 0 && spread, 6},             {loop == 2 && nyquist, 7},
        {loop == 2 && near_dc, 8}};
    out[loop] = 0;
    for (const auto& test : order) {
      if (test.first) {
        out[loop] = test.second;
        break;
      }
    }
  }
  return out;
}

}  // namespace independent

void test_loop_errors() {
  // Offset: M[0] = 2^20 and the others zero. f = 21 - 14 = 7, m[0] = 2^13,
  // Dm = 15 * 2^13 and -2^13. C = 2^18 shifts by 17 - 1 - 7 = 10, so 120
  // and -8. C = 3 * 2^16 shifts by 9, 1.5 times too large.
  tic::StatSums sums;
  sums.lane_sum[0] = 1 << 20;
  sums.count = 1u << 18;
  tic::LaneErrors n = tic::offset_errors(sums);
  check_equal(static_cast<long long>(n[0]), 120, "offset error, C = 2^18");
  check_equal(static_cast<long long>(n[9]), -8, "other lane, C = 2^18");
  sums.count = 3u << 16;
  n = tic::offset_errors(sums);
  check_equal(static_cast<long long>(n[0]), 240, "offset error, C = 3 * 2^16");
  check_equal(static_cast<long long>(n[9]), -16, "other lane, C = 3 * 2^16");

  // C = 1 and M[0] = 2^15: f = 2, m[0] = 2^13, shift 0 - 1 - 2 = -3, so
  // 8 * 122880 saturates at 2^19 - 1 and lane 9 reads 8 * -8192
  sums.lane_sum[0] = 1 << 15;
  sums.count = 1;
  n = tic::offset_errors(sums);
  check_equal(static_cast<long long>(n[0]), (1 << 19) - 1, "offset error saturated");
  check_equal(static_cast<long long>(n[9]), -65536, "offset error shifted left");

  // Gain: P = 2^26, lane 0 high and lane 1 low by 2^20. e = 27 - 14 = 13,
  // p = 8192, 8320, 8064, SP = 2^17, shift 17 - 15 = 2, Dp[0] = 2048.
  sums = tic::StatSums{};
  sums.power.fill(uint64_t{1} << 26);
  sums.power[0] += 1u << 20;
  sums.power[1] -= 1u << 20;
  n = tic::gain_errors(sums);
  check_equal(static_cast<long long>(n[0]), -512, "gain error of the high lane");
  check_equal(static_cast<long long>(n[1]), 512, "gain error of the low lane");
  check_equal(static_cast<long long>(n[7]), 0, "gain error of a matched lane");

  // P[2] one lower makes p[2] = 8191, SP = 131071 and the shift 1. Dp is
  // 2049, -2047, -15 and 1, so n = floor(-2049 / 2) = -1025, 1023, 7, -1.
  sums.power[2] -= 1;
  n = tic::gain_errors(sums);
  check_equal(static_cast<long long>(n[0]), -1025, "gain error floors");
  check_equal(static_cast<long long>(n[1]), 1023, "gain error of the low lane, shift 1");
  check_equal(static_cast<long long>(n[2]), 7, "gain error of the floored lane");
  check_equal(static_cast<long long>(n[7]), -1, "gain error of a matched lane, floored");

  // Skew: P = 2^20, R = 2^19, R[3] higher by 2^10. e = 7, p = 8192,
  // r = 4096 and r[3] = 4104, SP = 2^17, SR = 65544. k = 18 - 13 = 5,
  // a = 4096, b = 2048. Dp = 0, Dr = -8 and Dr[3] = 120, so d = 0.
  // N = 4096 * 1024 = 2^22, sq = 22 + 5 - 15 = 12. q = 8192 Dr, t = q >>> 8
  // = -256 and t[3] = 3840. p = 0, -256, -512, -768, 3072, 2816, .. 256,
  // pm = sum of p >>> 4 = 1152, e = pm - p and n = e >>> 4.
  sums = tic::StatSums{};
  sums.power.fill(uint64_t{1} << 20);
  sums.pair.fill(int64_t{1} << 19);
  sums.pair[3] += 1 << 10;
  n = tic::skew_errors(sums);
  const long long want[tic::kLanes] = {72,  88,  104, 120, -120, -104, -88, -72,
                                       -56, -40, -24, -8,  8,    24,   40,  56};
  bool skew_ok = true;
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    skew_ok = skew_ok && static_cast<long long>(n[lane]) == want[lane];
  }
  check(skew_ok, "skew errors of one excess pair product");

  // Near DC the prefix sums pass 2^19. R = 2^20 - 2^13 and R[3] higher by
  // 2^12: r = 8128, r[3] = 8160, SR = 130080, a = 4096, b = 4065,
  // N = 4096 * 15 = 61440, sq = 15 + 5 - 15 = 5. Dr = -32 and Dr[3] = 480,
  // t = (8192 Dr) >>> 1 = -131072 and 1966080. p = 0, -131072, -262144,
  // -393216, 1572864, 1441792, .. 131072 in two words, pm = 589824 and
  // n = (pm - p) >>> 4, the pattern above 512 times larger.
  sums.pair.fill((int64_t{1} << 20) - (1 << 13));
  sums.pair[3] += 1 << 12;
  n = tic::skew_errors(sums);
  const long long want_dc[tic::kLanes] = {36864,  45056,  53248,  61440,  -61440, -53248,
                                          -45056, -36864, -28672, -20480, -12288, -4096,
                                          4096,   12288,  20480,  28672};
  skew_ok = true;
  for (int lane = 0; lane < tic::kLanes; ++lane) {
    skew_ok = skew_ok && static_cast<long long>(n[lane]) == want_dc[lane];
  }
  check(skew_ok, "skew errors with prefix sums past 2^19");

  // Every error function and update test against the second implementation,
  // on statistics of random widths that reach every class shift
  uint64_t seed = 0x9E3779B97F4A7C15ull;
  auto next = [&seed]() {
    seed ^= seed << 13;
    seed ^= seed >> 7;
    seed ^= seed << 17;
    return seed;
  };
  auto below = [&next](int width) {
    return width == 0 ? uint64_t{0} : next() & ((uint64_t{1} << width) - 1);
  };
  auto spread = [&next, &below](int width, int64_t centre) {
    const int64_t value = centre + static_cast<int64_t>(below(width)) -
                          static_cast<int64_t>(below(width));
    return value;
  };
  int error_mismatches = 0;
  int reason_mismatches = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    tic::StatSums s;
    const int scale = static_cast<int>(next() % 40);
    const int detail = static_cast<int>(next() % (scale + 1));
    const double cosine = static_cast<double>(next() % 2001) / 1000.0 - 1.0;
    const int64_t base = static_cast<int64_t>(below(scale)) | (int64_t{1} << (scale / 2));
    for (int lane = 0; lane < tic::kLanes; ++lane) {
      const int64_t power = std::clamp<int64_t>(spread(detail, base), 0,
                                                (int64_t{1} << 40) - 1);
      s.power[lane] = static_cast<uint64_t>(power);
      s.pair[lane] = std::clamp<int64_t>(
          spread(detail, static_cast<int64_t>(cosine * static_cast<double>(power))),
          -(int64_t{1} << 40), (int64_t{1} << 40) - 1);
      s.lane_sum[lane] = std::clamp<int64_t>(spread(static_cast<int>(next() % 31), 0),
                                             -(int64_t{1} << 30), (int64_t{1} << 30) - 1);
    }
    s.count = static_cast<uint32_t>(below(static_cast<int>(next() % 20)));
    s.clip = static_cast<uint32_t>(below(static_cast<int>(next() % 12)));
    s.blocks = next() % 4 == 0 ? 1023 : 1024;
    s.block_square = below(static_cast<int>(next() % 37));
    s.block_sum = std::clamp<int64_t>(spread(static_cast<int>(next() % 23), 0),
                                      -(int64_t{1} << 22), (int64_t{1} << 22) - 1);
    tic::LoopConfig config;
    config.loop_enable = static_cast<uint32_t>(next() % 8);
    config.clip_shift = static_cast<uint32_t>(next() % 8);
    config.power_floor = static_cast<uint32_t>(below(static_cast<int>(next() % 25)));
    config.conc_shift = static_cast<uint32_t>(next() % 8);
    config.spread_shift = static_cast<uint32_t>(next() % 8);
    config.nyquist_shift = static_cast<uint32_t>(next() % 32);
    config.dc_shift = static_cast<uint32_t>(next() % 32);
    tic::LaneValues offsets{};
    for (int32_t& value : offsets) value = static_cast<int32_t>(spread(12, 0) / 2);
    const int w = 4 + static_cast<int>(next() % 13);

    const tic::LaneErrors got[3] = {tic::offset_errors(s), tic::gain_errors(s),
                                    tic::skew_errors(s)};
    const std::array<independent::Big, 16> expected[3] = {
        independent::offset_errors(s), independent::gain_errors(s),
        independent::skew_errors(s)};
    for (int loop = 0; loop < 3; ++loop) {
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        if (got[loop][lane] != expected[loop][lane]) ++error_mismatches;
        if (got[loop][lane] < -(1 << 19) || got[loop][lane] >= (1 << 19)) ++error_mismatches;
      }
    }
    if (tic::update_reasons(s, w, config, offsets) !=
            independent::reasons(s, w, config, offsets) ||
        tic::offset_test(s, offsets) != independent::offset_test(s, offsets) ||
        tic::concentration_test(s, w, config.conc_shift) !=
            independent::concentration_test(s, w, config.conc_shift)) {
      ++reason_mismatches;
    }
  }
  check_equal(error_mismatches, 0, "errors against the second implementation");
  check_equal(reason_mismatches, 0, "update tests against the second implementation");
}

void test_dither_lfsr() {
  // b = s[15] ^ s[13] ^ s[12] ^ s[10]; from 0xACE1 b = 1 ^ 1 ^ 0 ^ 1 = 1
  check_equal(tic::dither_lfsr_step(0xACE1u), 0x59C3, "first dither step");
  check_equal(tic::dither_lfsr_step(0x59C3u), 0xB387, "second dither step");
  check_equal(tic::dither_lfsr_step(0xB387u), 0x670F, "third dither step");
  uint16_t state = tic::kDitherSeed;
  const uint16_t lanes[] = {0xE455, 0xDD17, 0xE30B};
  for (const uint16_t want : lanes) {
    for (int step = 0; step < 16; ++step) state = tic::dither_lfsr_step(state);
    check_equal(state, want, "state before a lane's step");
  }
  check_equal(tic::dither(0xE455, 6), 57, "dither of SHIFT 6");
  check_equal(tic::dither(0xE455, 16), 0xE455, "dither of SHIFT 16");
  check_equal(tic::dither(0xE455, 20), 0xE4550, "dither of SHIFT 20");
  check_equal(tic::dither(0xE455, 0), 0, "dither of SHIFT 0");

  // x^16 + x^14 + x^13 + x^11 + 1 is primitive
  state = tic::kDitherSeed;
  int period = 0;
  do {
    state = tic::dither_lfsr_step(state);
    ++period;
  } while (state != tic::kDitherSeed && period < (1 << 16));
  check_equal(period, (1 << 16) - 1, "dither LFSR period");
}

long long vector_total(const tic::LaneValues& values) {
  long long total = 0;
  for (const int32_t value : values) total += value;
  return total;
}

void test_zero_sum() {
  // T = 120 with all sixteen lanes free: q = 7 = T >>> 4 and rest = 8 =
  // T mod 16, taken from lanes 0 to 7
  std::array<int64_t, kLanes> v{};
  for (int lane = 0; lane < kLanes; ++lane) v[lane] = lane;
  tic::LaneValues out = tic::zero_sum(v, -4096, 4095, 0);
  check_equal(out[0], -8, "lane 0 after the zero-sum");
  check_equal(out[7], -1, "lane 7 takes the remainder");
  check_equal(out[8], 1, "lane 8 does not");
  check_equal(out[15], 8, "lane 15");
  check_equal(vector_total(out), 0, "vector sums to zero");

  // T = -17 < 0: every lane is below 2047, so q = 1 and rest = 1, and lane 0
  // takes 2
  v.fill(0);
  v[0] = -17;
  out = tic::zero_sum(v, -2048, 2047, 0);
  check_equal(out[0], -15, "negative total, lane 0");
  check_equal(out[1], 1, "negative total, lane 1");
  check_equal(out[15], 1, "negative total, lane 15");

  // The remainder starts at lane 5 in update 5 (or 21, 37, ...): lanes 5
  // to 12 take it, and lane 4 is the last in the order
  for (int lane = 0; lane < kLanes; ++lane) v[lane] = lane;
  out = tic::zero_sum(v, -4096, 4095, 5);
  check_equal(out[4], -3, "rotated remainder, lane 4 left out");
  check_equal(out[5], -3, "rotated remainder, lane 5 first");
  check_equal(out[12], 4, "rotated remainder, lane 12 last");
  check_equal(out[13], 6, "rotated remainder, lane 13 left out");
  check_equal(out[0], -7, "rotated remainder, lane 0 left out");

  // Lane 0 at -4096 cannot move down. T = 57329 goes to the other fifteen
  // lanes: q = 3821, rest = 14, so lanes 1 to 14 take 3822 and lane 15 3821.
  v.fill(4095);
  v[0] = -4096;
  out = tic::zero_sum(v, -4096, 4095, 0);
  check_equal(out[0], -4096, "lane at the low limit left alone");
  check_equal(out[1], 273, "free lane with the remainder");
  check_equal(out[15], 274, "free lane without the remainder");
  check_equal(vector_total(out), 0, "sum with one lane at the limit");

  // Gains of lanes 0 to 6 at -2048 and 7 to 15 at 2047: T = 4087 over the
  // nine lanes above -2048, q = 454 and rest = 1. In update 0 lane 7 is the
  // first free lane in the order, in update 10 lane 10 is.
  for (int lane = 0; lane < kLanes; ++lane) v[lane] = lane < 7 ? -2048 : 2047;
  out = tic::zero_sum(v, -2048, 2047, 0);
  check_equal(out[0], -2048, "gain lane 0 stays at the limit");
  check_equal(out[6], -2048, "gain lane 6 stays at the limit");
  check_equal(out[7], 1592, "gain lane 7 takes the remainder");
  check_equal(out[8], 1593, "gain lane 8");
  check_equal(out[15], 1593, "gain lane 15");
  check_equal(vector_total(out), 0, "gains at both limits sum to zero");
  out = tic::zero_sum(v, -2048, 2047, 10);
  check_equal(out[7], 1593, "rotated, gain lane 7");
  check_equal(out[10], 1592, "rotated, gain lane 10 takes the remainder");
  check_equal(vector_total(out), 0, "rotated gains sum to zero");

  // T < 0 with lanes 0 to 6 at 2047 and 7 to 15 at -1800: T = -1871 over
  // the nine lanes below 2047, q = 207, rest = 8. From lane 9 the order of
  // the free lanes is 9 to 15, 7, 8, so lane 8 alone takes 207.
  for (int lane = 0; lane < kLanes; ++lane) v[lane] = lane < 7 ? 2047 : -1800;
  out = tic::zero_sum(v, -2048, 2047, 9);
  check_equal(out[0], 2047, "negative total, lane at the high limit");
  check_equal(out[7], -1592, "negative total, lane 7 takes the remainder");
  check_equal(out[8], -1593, "negative total, lane 8 without it");
  check_equal(out[9], -1592, "negative total, lane 9 first");
  check_equal(vector_total(out), 0, "negative total sums to zero");

  // Three gain lanes held at 2047 against thirteen stepped down: T = -3148
  // over the thirteen lanes below 2047, q = 242 and rest = 2
  for (int lane = 0; lane < 13; ++lane) v[lane] = lane % 2 == 0 ? -715 : -714;
  for (int lane = 13; lane < kLanes; ++lane) v[lane] = 2047;
  out = tic::zero_sum(v, -2048, 2047, 0);
  check_equal(out[0], -472, "lane 0 with the remainder");
  check_equal(out[1], -471, "lane 1 with the remainder");
  check_equal(out[2], -473, "lane 2 without it");
  check_equal(out[13], 2047, "lane at the high limit");
  check_equal(vector_total(out), 0, "sum with three lanes at the limit");

  // Settle pass. T = 26263 with q = 1641 and rest = 7 clamps lanes 0 and 1,
  // leaving 1641. The second pass shares it over lanes 1 to 15 (q = 109,
  // rest = 6) and clamps lane 1 again, leaving 52, which the settle pass
  // takes from lane 2 (295 - 52), the first lane that can give it.
  v.fill(2047);
  v[0] = -2047;
  v[1] = -348;
  out = tic::zero_sum(v, -2048, 2047, 0);
  check_equal(out[0], -2048, "settle, lane 0 at the limit");
  check_equal(out[1], -2048, "settle, lane 1 at the limit");
  check_equal(out[2], 243, "settle, lane 2 takes the carry");
  check_equal(out[3], 295, "settle, lane 3");
  check_equal(out[7], 297, "settle, lane 7");
  check_equal(vector_total(out), 0, "settle pass leaves a zero sum");
}

void test_loop_step() {
  // Clamp: lane 0 at 4000 stepped up by the full 1024 and lane 1 down, both
  // clamped. T = -1 and lane 0 cannot move up, so lane 1 takes the 1.
  tic::LoopConfig::Step step;
  tic::LaneErrors errors{};
  errors[0] = (1 << 19) - 1;
  errors[1] = -(1 << 19);
  tic::LaneValues active{};
  active[0] = 4000;
  active[1] = -4000;
  uint16_t lfsr = tic::kDitherSeed;
  tic::LoopResult result = tic::loop_step(errors, active, -4096, 4095, 1, step, step.step_max, 0, lfsr);
  check_equal(result.next[0], 4095, "stepped lane clamped high");
  check_equal(result.next[1], -4095, "stepped lane takes the remainder");
  check_equal(result.next[2], 0, "unstepped lane");
  check_equal(result.next[15], 0, "lane 15 left alone");
  check_equal(result.largest_step, 1024, "largest step at STEP_MAX");
  check(result.clamped, "clamped vector");
  check_equal(lfsr, 0xAFDA, "LFSR after sixteen lanes");

  // Dither: n = 100 at SHIFT 6 with d = 57 (lane 0's state 0xE455) steps
  // (100 + 57) >>> 6 = 2, and lane 1 with n = -100 and d = 0xDD17 >> 10 = 55
  // steps -1. Leakage of c >>> 2 steps lanes 2 and 3 by 2 and -1. Then
  // T = 2, so lanes 0 and 1 each give back one.
  errors = {};
  errors[0] = 100;
  errors[1] = -100;
  active = {};
  active[2] = -7;
  active[3] = 7;
  step.leak_shift = 2;
  lfsr = tic::kDitherSeed;
  result = tic::loop_step(errors, active, -2048, 2047, 6, step, step.step_max, 0, lfsr);
  check_equal(result.next[0], 1, "dithered step up");
  check_equal(result.next[1], -2, "dithered step down");
  check_equal(result.next[2], -5, "leakage of -7 >>> 2 = -2");
  check_equal(result.next[3], 6, "leakage of 7 >>> 2 = 1");
  check_equal(result.largest_step, 2, "largest step after leakage");
  check(!result.clamped, "not clamped");
}

void test_skew_limits() {
  // Skews stay within 1510 of the lane mean, and the skew step limit halves
  // with every gear
  check_equal(tic::loop_range(tic::kSkew).lo, -1510, "skew range low");
  check_equal(tic::loop_range(tic::kSkew).hi, 1510, "skew range high");
  check_equal(tic::loop_range(tic::kGain).hi, 2047, "gain range high");
  tic::LoopConfig::Step step;
  tic::Gear gear;
  gear.k = 5;
  check_equal(tic::step_limit(tic::kSkew, step, gear), 32, "skew step limit in gear 5");
  check_equal(tic::step_limit(tic::kGain, step, gear), 1024, "gain step limit in gear 5");
  gear.k = 31;
  step.step_max = 65535;
  check_equal(tic::step_limit(tic::kSkew, step, gear), 0, "skew step limit in gear 31");

  // A lane at 1500 stepped up by 32 stops at 1510, and the zero-sum pass
  // gives the remainder of 10 to lanes 5 to 14
  tic::LaneErrors errors{};
  errors[0] = tic::Wide{1} << 30;
  tic::LaneValues active{};
  active[0] = 1500;
  active[1] = -1500;
  uint16_t lfsr = tic::kDitherSeed;
  const tic::LoopResult result =
      tic::loop_step(errors, active, -1510, 1510, 6, step, 32, 5, lfsr);
  check_equal(result.largest_step, 32, "skew step at the gear's limit");
  check_equal(result.next[0], 1510, "skew lane clamped at 1 ps");
  check_equal(result.next[5], -1, "remainder on lane 5");
  check(result.clamped, "skew vector clamped");
}

void test_gear_schedule() {
  // Reset steps of the offset loop: 1 for four learned updates, then one
  // more per four, and 6 from the 21st on
  tic::LoopConfig::Step step;
  tic::Gear gear;
  bool shifts_ok = true;
  for (int update = 1; update <= 30; ++update) {
    const uint32_t want = update <= 20 ? 1 + (update - 1) / 4 : 6;
    shifts_ok = shifts_ok && tic::loop_shift(step, gear) == want;
    tic::advance_gear(gear, step);
  }
  check(shifts_ok, "offset shifts 1,1,1,1,2,..,5,6,6");
  check_equal(gear.k, 5, "final gear count");

  step.shift_final = 3;
  step.shift_start = 5;
  check_equal(tic::loop_shift(step, tic::Gear{}), 3, "SHIFT_FINAL below SHIFT_START");
  check_equal(tic::restored_gear(step).k, 0, "restored gear with no gears to go");
  step.shift_start = 1;
  step.shift_final = 7;
  check_equal(tic::restored_gear(step).k, 6, "restored gear");
  step.gear_updates = 0;
  check_equal(tic::loop_shift(step, tic::Gear{}), 7, "GEAR_UPDATES 0 starts in the final gear");
}

// The example of the specification, a COUNT of 0 and the saturating run
void test_monitor_rule() {
  tic::Monitor converged;
  const uint32_t steps[] = {900, 70, 40, 12, 3, 20};
  std::string flags;
  int rises = 0;
  for (const uint32_t step : steps) {
    rises += tic::monitor_update(converged, step < 64, 4);
    flags += converged.flag ? '1' : '0';
  }
  check(flags == "000001", "CONVERGED after steps 900, 70, 40, 12, 3, 20");
  check_equal(rises, 1, "one rising edge");
  check(!tic::monitor_update(converged, true, 4), "no edge while the flag stays");
  check(!tic::monitor_update(converged, false, 4) && !converged.flag, "flag falls on a miss");

  tic::Monitor immediate;
  check(tic::monitor_update(immediate, false, 0), "COUNT 0 sets the flag on any learned update");

  tic::Monitor long_run;
  for (int update = 0; update < 300; ++update) tic::monitor_update(long_run, true, 255);
  check_equal(long_run.run, 255, "run counter saturates at 255");
  check(long_run.flag, "COUNT 255 reached by the saturated run");
}

// STARVE_LIMIT 1 in TRACK with the receive window closed: STARVED from the
// 1024th cycle after the start, then every 1024 cycles, and never with 0
void test_starvation() {
  Bench bench;
  bench.reset();
  bench.write(0x014, 1u << 9);
  bench.write(0x054, 1);
  const uint64_t r = bench.write(kModeReq, 1).done + 1;
  bench.idle(static_cast<int>(r + 1030 - bench.now()));
  check(!bench.log.at(r + 1025).irq && bench.log.at(r + 1026).irq,
        "STARVED set at the end of r + 1024");
  const uint64_t cleared = bench.write(0x010, 1u << 9).done;
  bench.idle(4);
  check(bench.log.at(cleared + 1).irq && !bench.log.at(cleared + 2).irq, "STARVED cleared");
  bench.idle(static_cast<int>(r + 2060 - bench.now()));
  check(!bench.log.at(r + 2049).irq && bench.log.at(r + 2050).irq,
        "STARVED set again at the end of r + 2048");

  bench.write(0x054, 0);
  bench.write(0x010, 1u << 9);
  bench.idle(20000);
  check_equal(bench.read(0x010).rdata, 0, "STARVE_LIMIT 0 never sets STARVED");
}

void test_update_reasons() {
  // Matched lanes of a tone near 0.1 fs: P = 2^30, R = P cos w. e = 17,
  // p = 8192, r = 868657905 >> 17 = 6627, SP = 2^17, SR = 106032.
  tic::StatSums sums;
  sums.power.fill(uint64_t{1} << 30);
  sums.pair.fill(static_cast<int64_t>(0.809 * (1 << 30)));
  sums.count = 200000;
  const tic::LoopConfig config;
  const tic::LaneValues zero{};
  using Reasons = std::array<uint32_t, tic::kLoops>;
  auto reasons = [&](const tic::StatSums& s, const tic::LoopConfig& c) {
    return tic::update_reasons(s, 12, c, zero);
  };
  check(reasons(sums, config) == Reasons{0, 0, 0}, "every loop learns");

  tic::LoopConfig disabled = config;
  disabled.loop_enable = 5;
  check(reasons(sums, disabled) == Reasons{0, 1, 0}, "gain loop disabled");

  // CL > 2^12 >> 2 = 1024
  tic::StatSums clipped = sums;
  clipped.clip = 1024;
  check(reasons(clipped, config) == Reasons{0, 0, 0}, "1024 clipped windows pass");
  clipped.clip = 1025;
  check(reasons(clipped, config) == Reasons{4, 4, 4}, "1025 clipped windows freeze");

  // P = 2^24 gives e = 11 and SP = 2^17, the floor 4096 << 5 = 2^17: SP
  // passes. One P lower makes p[3] = 8191 and SP = 2^17 - 1.
  tic::StatSums quiet = sums;
  quiet.power.fill(uint64_t{1} << 24);
  quiet.pair.fill(static_cast<int64_t>(0.809 * (1 << 24)));
  check(reasons(quiet, config) == Reasons{0, 0, 0}, "power at the floor");
  quiet.power[3] -= 1;
  check(reasons(quiet, config)[1] == 3, "power below the floor");

  // The floor saturates at 2^19 - 1 before the compare: with e = 0 and
  // W = 12 it is 4096 << 16, so even the largest SP is low power
  tic::StatSums small = sums;
  small.power.fill((1u << 14) - 1);
  small.pair.fill(0);
  check(reasons(small, config)[1] == 3, "floor saturated to the word");

  // Offset test with C = 200000: lead 17, cm = 200000 >> 10 = 195, limit
  // 20 cm = 3900. M[0] = 8323 * 2^11 has 25 bits, f = 11, m[0] = 8323,
  // Dm[0] = 15 * 8323 = 124845, n0 = 124845 >>> (17 - 1 - 11) = 3901.
  // One less in M[0] gives m[0] = 8322 and n0 = 124830 >>> 5 = 3900.
  tic::StatSums offset = sums;
  offset.lane_sum[0] = 8323 * 2048;
  check(reasons(offset, config)[0] == 5, "offset estimate past 20 cm");
  offset.lane_sum[0] = 8323 * 2048 - 1;
  check(reasons(offset, config)[0] == 0, "offset estimate at 20 cm");

  // Negative: M[0] = -8320 * 2^11 gives Dm[0] = -124800 and n0 = -3900,
  // one less floors m[0] to -8321 and n0 to floor(-124815 / 32) = -3901
  offset.lane_sum[0] = -8320 * 2048;
  check(reasons(offset, config)[0] == 0, "negative offset estimate at 20 cm");
  offset.lane_sum[0] = -8320 * 2048 - 1;
  check(reasons(offset, config)[0] == 5, "negative offset estimate past 20 cm");
  tic::LaneValues held{};
  held[0] = 1;  // (195 * 1) >>> 7 = 1 brings -3901 back to -3900
  check(tic::update_reasons(offset, 12, config, held)[0] == 0, "active offset counted");

  // A common offset of 50 LSB (3200) in every lane is no lane error. One
  // lane at 2731 against mo = 170 gives (195 * 2561) >>> 7 = 3901 and fires,
  // 2730 gives (195 * 2560) >>> 7 = 3900 and does not.
  tic::LaneValues common{};
  common.fill(3200);
  check(tic::update_reasons(sums, 12, config, common)[0] == 0, "common offset of 50 LSB");
  common.fill(0);
  common[4] = 2731;
  check(tic::update_reasons(sums, 12, config, common)[0] == 5, "one lane 40 LSB off the mean");
  common[4] = 2730;
  check(tic::update_reasons(sums, 12, config, common)[0] == 0, "one lane inside 40 LSB of the mean");

  // Spread: P[5] = 2^30 + 2^28 gives p[5] = 10240, SP = 133120 and
  // Dp[5] = 30720 against SP >> 3 = 16640
  tic::StatSums spread = sums;
  spread.power[5] += uint64_t{1} << 28;
  check(reasons(spread, config) == Reasons{0, 6, 6}, "spread of one lane power");

  // Near fs/2: r = floor(-1063004405 / 2^17) = -8111, SR = -129776,
  // (SP + SR) << 6 = 82944 < SP. Near DC: r = 8183, SR = 130928,
  // (SP - SR) << 8 = 36864 < SP.
  tic::StatSums nyquist = sums;
  nyquist.pair.fill(-static_cast<int64_t>(0.99 * (1 << 30)));
  check(reasons(nyquist, config) == Reasons{0, 0, 7}, "near fs/2");
  tic::StatSums dc = sums;
  dc.pair.fill(static_cast<int64_t>(0.999 * (1 << 30)));
  check(reasons(dc, config) == Reasons{0, 0, 8}, "near DC");

  // Concentration: BQ = 4 << 10 gives h = 0, bq = 4, V = 4. e = 17 reads X
  // with ex = 14: P[0] >> 14 = P[1] >> 14 = 65536 and R[0] >>> 14 =
  // (2^30 - 2^17) >> 14 = 65528, so X = 16 and the shift is
  // 12 + 2 + 0 + 2 - 14 = 2: V > 4 fires only from BQ = 5 << 10.
  tic::StatSums conc = sums;
  conc.blocks = 1024;
  conc.block_square = 4 << 10;
  conc.power[0] = conc.power[1] = uint64_t{1} << 30;
  conc.pair[0] = (int64_t{1} << 30) - (int64_t{32} << 12);
  check(!tic::concentration_test(conc, 12, 2), "V equal to sh(X, -1)");
  conc.block_square = 5 << 10;
  check(tic::concentration_test(conc, 12, 2), "V above sh(X, -1)");
  conc.blocks = 1023;
  check(!tic::concentration_test(conc, 12, 2), "fewer than 1024 blocks");

  // With BQ = 66560 << 18, BQ >> 10 has 25 bits and h = 7 rounds up to 8:
  // bq = 66560, bs = (-2^22 >>> 10) >>> 4 = -256, V = 66560 - 65536 = 1024.
  // R[0] = -2^30 makes R[0] >>> 14 = -65536 and X = 262144, CONC_SHIFT 0
  // shifts it by 12 + 0 + 8 + 2 - 14 = 8 to 1024.
  conc.blocks = 1024;
  conc.pair[0] = -(int64_t{1} << 30);
  conc.block_sum = -(int64_t{1} << 22);
  conc.block_square = uint64_t{66560} << 18;
  check(!tic::concentration_test(conc, 12, 0), "V equal to X >> 5, h = 8");
  conc.block_square += uint64_t{1} << 18;
  check(tic::concentration_test(conc, 12, 0), "V above X >> 5, h = 8");

  // Lanes 0 and 1 within one mantissa LSB: P[0] = P[1] = 2^30 + 2^17 - 2^14
  // and R[0] = 2^30 give p = r = 8192 at e = 17, which would read X = 0. At
  // ex = 14: 2 (65536 + 7) - 2 * 65536 = 14, the shift is 12 + 2 + 0 + 2 - 14
  // = 2 and sh(14, 2) = 3, so V = 3 holds and V = 4 fires.
  conc = sums;
  conc.blocks = 1024;
  conc.power[0] = conc.power[1] = (uint64_t{1} << 30) + (1 << 17) - (1 << 14);
  conc.pair[0] = int64_t{1} << 30;
  conc.block_square = 3 << 10;
  check(!tic::concentration_test(conc, 12, 2), "V equal to X with three bits more");
  conc.block_square = 4 << 10;
  check(tic::concentration_test(conc, 12, 2), "V above X with three bits more");
}

// One update at W = 13 on a constant word x = k - 8, so C = 2^18 and the
// offset loop alone learns: its error is 4 (16 x + 8) and its first step at
// SHIFT 1 is 32 x + 16 exactly. Gain and skew see too little power. Returns
// the cycle of the last window.
uint64_t enter_constant_update(Bench& bench) {
  Bench::Word word{};
  for (int k = 0; k < kLanes; ++k) word[k] = k - 8;
  bench.stimulus = [word](uint64_t) { return word; };
  bench.reset();
  bench.write(0x050, 0);
  bench.write(0x020, 13 | (7u << 8));
  bench.write(0x014, 1u << 10);
  bench.in.rx_window = true;
  bench.idle(3);
  const uint64_t entered = bench.write(kModeReq, 1).done;

  // Last window from the schedule, every candidate kept
  uint64_t n_last = entered + 3;
  uint32_t state = tic::kCaptureSeed;
  for (int window = 1; window < (1 << 13); ++window) {
    for (int step = 0; step < 5; ++step) state = tic::capture_lfsr_step(state);
    n_last += 32 + (state & 31u);
  }
  return n_last;
}

bool offsets_stepped(Bench& bench, uint32_t base) {
  bool stepped = true;
  for (int k = 0; k < kLanes; ++k) {
    stepped = stepped && bench.read(base + 4 * k).rdata ==
                             static_cast<uint32_t>(32 * (k - 8) + 16);
  }
  return stepped;
}

void test_update_port_level() {
  Bench bench;
  const uint64_t n_last = enter_constant_update(bench);
  const uint64_t a = n_last + 8192;

  bench.idle(static_cast<int>(n_last + 47 - bench.now()));
  check(!bench.model.loop().busy(), "update not busy in n_last + 47");
  bench.idle(1);
  check(bench.model.loop().busy(), "update busy from n_last + 48");
  check_equal(bench.read(kStatus).rdata & 0xF, 0x9, "STATUS: TRACK and UPDATE_BUSY");
  const Transfer held = bench.write(kModeReq, 0);
  check(!held.error, "MODE_REQ accepted during the update");

  bench.idle(static_cast<int>(a - 1 - bench.now()));
  check_equal(bench.read(0x070).rdata, 0, "UPDATE_COUNT in cycle a");
  check_equal(bench.read(0x060).rdata, 0x00F00101u,
              "HEALTH_OFFSET in a+3: learned, UPDATES 1, LAST_STEP 240");
  check(!bench.model.loop().busy() && bench.model.mode() == 1, "update ended in a+5");
  bench.idle(1);
  check_equal(bench.model.mode(), 0, "mode changed at the end of a+5");
  check_equal(bench.read(0x070).rdata, 1, "UPDATE_COUNT after the commit");
  check(!bench.log.at(a + 1).irq && bench.log.at(a + 2).irq, "irq of UPDATE_DONE in a+2");

  check(offsets_stepped(bench, 0x200), "offsets stepped by 32 x + 16");
  check_equal(bench.read(0x240).rdata, 0, "gains held");
  check_equal(bench.read(0x060).rdata, 0x00F00104u, "HEALTH_OFFSET after leaving TRACK");
  check_equal(bench.read(0x064).rdata, 0x4, "HEALTH_GAIN after leaving TRACK");
  check_equal(bench.read(0x078).rdata, 0, "GEAR after one learned update");
  check_equal(bench.read(0x010).rdata, 1u << 10, "UPDATE_DONE");
}

// The same update with a SOFT_RESET whose access phase is in cycle a. It is
// held to a+5, so its shadow reload comes after the commit and keeps it.
void test_update_commit_cycle_hold() {
  Bench bench;
  const uint64_t a = enter_constant_update(bench) + 8192;
  bench.idle(static_cast<int>(a - 1 - bench.now()));
  const Transfer soft_reset = bench.write(kCmd, 1u << 1);
  check_equal(static_cast<long long>(soft_reset.done), static_cast<long long>(a + 5),
              "SOFT_RESET with its access phase in a completes in a+5");
  check(offsets_stepped(bench, 0x200), "active offsets stepped after SOFT_RESET in a");
  check(offsets_stepped(bench, 0x100), "shadow offsets reloaded with the stepped values");
  check_equal(bench.read(0x070).rdata, 0, "UPDATE_COUNT cleared by the soft reset");
}

// Configuration read in the named cycles of the update, u0 = n_last + 48.
// A write that completes in cycle c - 1 is seen by a read in cycle c, one
// that completes in c is not. The early run completes LOOP_ENABLE 5 in
// u0 + 255, SHIFT_START 2 in u0 + 1023 and CONV_CFG (threshold 241, count 1)
// in u0 + 7935: the gain loop shows REASON 1, the offsets step by
// (4 (16 x + 8) + d) >>> 2 = 16 x + 8 and the largest step of 120 sets
// CONVERGED. The late run completes each one cycle later and sees none:
// REASON 3, steps of 32 x + 16 and no CONVERGED.
void test_update_named_cycles() {
  for (const uint64_t late : {uint64_t{0}, uint64_t{1}}) {
    Bench bench;
    const uint64_t n_last = enter_constant_update(bench);
    const uint64_t u0 = n_last + 48;
    auto write_done_in = [&bench](uint64_t cycle, uint32_t addr, uint32_t data) {
      bench.idle(static_cast<int>(cycle - 1 - bench.now()));
      check_equal(static_cast<long long>(bench.write(addr, data).done),
                  static_cast<long long>(cycle), "write completes in the chosen cycle");
    };
    write_done_in(u0 + 255 + late, 0x020, 13 | (5u << 8));
    write_done_in(u0 + 1023 + late, 0x024, 0x00040602u);
    write_done_in(u0 + 7935 + late, 0x058, 241 | (1u << 16));
    bench.idle(static_cast<int>(n_last + 8192 + 8 - bench.now()));
    check_equal(bench.read(0x070).rdata, 1, "one update committed");

    bool stepped = true;
    for (int k = 0; k < kLanes; ++k) {
      const int32_t want = late ? 32 * (k - 8) + 16 : 16 * (k - 8) + 8;
      stepped = stepped && bench.read(0x200 + 4 * k).rdata == static_cast<uint32_t>(want);
    }
    check(stepped, late ? "SHIFT_START completed in u0 + 1024 not seen"
                        : "SHIFT_START completed in u0 + 1023 seen");
    const uint32_t gain = bench.read(0x064).rdata;
    check_equal((gain & TIC_HEALTH_REASON_MASK) >> TIC_HEALTH_REASON_LSB, late ? 3 : 1,
                late ? "LOOP_ENABLE completed in u0 + 256 not seen"
                     : "LOOP_ENABLE completed in u0 + 255 seen");
    const uint32_t offset = bench.read(0x060).rdata;
    check_equal((offset & TIC_HEALTH_CONVERGED) != 0, late ? 0 : 1,
                late ? "CONV_CFG completed in u0 + 7936 not seen"
                     : "CONV_CFG completed in u0 + 7935 seen");
  }
}

}  // namespace

int main() {
  try {
    test_shifts_and_fields();
    test_booth_digits();
    test_bypass_is_four_x();
    test_lane_examples();
    test_differentiator();
    test_saturation_and_widths();
    test_crc();
    test_diff_gain();
    test_reset_values();
    test_latency_and_bypass_output();
    test_commit_and_bypass();
    test_invalid_words();
    test_restore_and_snapshot();
    test_merge_hold();
    test_capture_lfsr();
    test_tap_and_level();
    test_window_products();
    test_statistics_constant_word();
    test_lead_and_mantissas();
    test_loop_errors();
    test_dither_lfsr();
    test_zero_sum();
    test_loop_step();
    test_skew_limits();
    test_gear_schedule();
    test_monitor_rule();
    test_starvation();
    test_update_reasons();
    test_update_port_level();
    test_update_commit_cycle_hold();
    test_update_named_cycles();
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }

  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
