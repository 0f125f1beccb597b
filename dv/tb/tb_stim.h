// Converter word source and radio control
#pragma once

#include <cstdint>

#include "tb_env.h"

namespace tb {

struct AdcProfile {
  // Weights of the segment kinds
  double random = 1.0;
  double tone = 1.0;
  double full_scale = 0.3;
  double constant = 0.2;

  // Single invalid words and long gaps
  double drop = 0.01;
  double gap = 0.0005;
  uint64_t gap_max = 64;

  uint64_t segment_min = 64;
  uint64_t segment_max = 4096;
};

class AdcSource {
 public:
  explicit AdcSource(Env& env);
  ~AdcSource();

  AdcProfile profile;

  // While disabled the test drives adc_valid and adc itself
  bool enabled = true;

 private:
  enum class Kind { kRandom, kTone, kFullScale, kConstant };

  void next();
  void start_segment();
  int32_t tone_sample(uint64_t index) const;

  Env& env_;
  int id_;
  Kind kind_ = Kind::kRandom;
  uint64_t segment_left_ = 0;
  uint64_t gap_left_ = 0;
  uint64_t sample_index_ = 0;
  double amplitude_ = 0.0;
  double frequency_ = 0.0;
  double phase_ = 0.0;
  double dc_ = 0.0;
  int32_t level_ = 0;
};

class RadioControl {
 public:
  explicit RadioControl(Env& env);
  ~RadioControl();

 private:
  Env& env_;
  int id_;
  uint64_t window_left_ = 0;
};

}  // namespace tb
