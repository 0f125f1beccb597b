#include "tb_stim.h"

#include <algorithm>
#include <cmath>

namespace tb {

namespace {
constexpr double kTwoPi = 6.283185307179586;
}  // namespace

AdcSource::AdcSource(Env& env) : env_(env) {
  id_ = env_.add_driver([this](Env&) {
    if (enabled) next();
  });
}

AdcSource::~AdcSource() { env_.remove(id_); }

void AdcSource::start_segment() {
  const double total = profile.random + profile.tone + profile.full_scale + profile.constant;
  double pick = std::uniform_real_distribution<double>(0.0, total)(env_.rng);
  if ((pick -= profile.random) < 0) {
    kind_ = Kind::kRandom;
  } else if ((pick -= profile.tone) < 0) {
    kind_ = Kind::kTone;
  } else if ((pick -= profile.full_scale) < 0) {
    kind_ = Kind::kFullScale;
  } else {
    kind_ = Kind::kConstant;
  }
  segment_left_ = env_.uniform(profile.segment_min, profile.segment_max);

  // Tones up to and a little past full scale, so the clip codes appear
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  amplitude_ = 2300.0 * unit(env_.rng);
  frequency_ = 0.5 * unit(env_.rng);
  phase_ = kTwoPi * unit(env_.rng);
  dc_ = 64.0 * (unit(env_.rng) - 0.5);
  level_ = static_cast<int32_t>(env_.uniform_signed(kSampleMin, kSampleMax));
}

int32_t AdcSource::tone_sample(uint64_t index) const {
  const double angle = kTwoPi * frequency_ * static_cast<double>(index) + phase_;
  const double value = std::round(dc_ + amplitude_ * std::sin(angle));
  return static_cast<int32_t>(std::clamp<double>(value, kSampleMin, kSampleMax));
}

void AdcSource::next() {
  tic::PortIn& in = env_.in;
  if (segment_left_ == 0) start_segment();
  --segment_left_;

  if (gap_left_ == 0 && env_.chance(profile.gap)) gap_left_ = env_.uniform(1, profile.gap_max);
  bool valid = true;
  if (gap_left_ > 0) {
    --gap_left_;
    valid = false;
  } else if (env_.chance(profile.drop)) {
    valid = false;
  }
  in.adc_valid = valid;

  for (int k = 0; k < tic::kLanes; ++k) {
    int32_t x = 0;
    switch (kind_) {
      case Kind::kRandom:
        x = static_cast<int32_t>(env_.uniform_signed(kSampleMin, kSampleMax));
        break;
      case Kind::kTone:
        x = tone_sample(sample_index_ + k);
        break;
      case Kind::kFullScale:
        x = env_.chance(0.5) ? kSampleMax : kSampleMin;
        break;
      case Kind::kConstant:
        x = level_;
        break;
    }
    // Invalid words carry junk that the block must ignore
    in.adc[k] = valid ? x : static_cast<int32_t>(env_.uniform_signed(kSampleMin, kSampleMax));
  }
  sample_index_ += tic::kLanes;
}

RadioControl::RadioControl(Env& env) : env_(env) {
  id_ = env_.add_driver([this](Env&) {
    tic::PortIn& in = env_.in;
    if (window_left_ == 0) {
      in.rx_window = !in.rx_window;
      window_left_ = env_.uniform(1, 2000);
    }
    --window_left_;
    in.agc_step = env_.chance(0.002);
  });
}

RadioControl::~RadioControl() { env_.remove(id_); }

}  // namespace tb
