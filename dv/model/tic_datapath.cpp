// Correction path, stepped per input word

#include "tic_datapath.h"

#include "tic_arith.h"

namespace tic {

void CorrectionPath::reset() {
  input_ = Word{};
  gained_ = Word{};
  delayed_ = Word{};
  aligned_ = Word{};
  corrected_ = Word{};
  output_ = Word{};
}

CorrectionPath::Word CorrectionPath::gain_step(const Word& word,
                                               const CoefSet& active,
                                               bool bypass) {
  Word next = word;
  next.bypass = bypass;
  for (int lane = 0; lane < kLanes; ++lane) {
    const int32_t offset = bypass ? 0 : active.offset[lane];
    const int32_t gain = bypass ? 0 : active.gain[lane];
    next.u[lane] = gain_stage(word.x[lane], offset, gain);
    next.r[lane] = diff_input(next.u[lane]);
  }
  return next;
}

CorrectionPath::Word CorrectionPath::skew_step(const Word& previous,
                                               const Word& word,
                                               const Word& next,
                                               const CoefSet& active) {
  // Stream of r around this word: previous, own and next word
  std::array<int32_t, 3 * kLanes> stream{};
  for (int lane = 0; lane < kLanes; ++lane) {
    stream[lane] = previous.r[lane];
    stream[kLanes + lane] = word.r[lane];
    stream[2 * kLanes + lane] = next.r[lane];
  }

  Word result = word;
  for (int lane = 0; lane < kLanes; ++lane) {
    DiffWindow window{};
    for (int i = 0; i < static_cast<int>(window.size()); ++i) {
      window[i] = stream[kLanes + lane - kDiffTaps + i];
    }
    const int32_t dr = diff_output(window);
    const int32_t skew = word.bypass ? 0 : active.skew[lane];
    const int32_t y = skew_stage(word.u[lane], dr, skew);
    result.y[lane] = word.valid ? y : 0;
  }
  return result;
}

void CorrectionPath::clock(bool adc_valid, const Lanes& adc,
                           const CoefSet& active, bool bypass) {
  // Skew stage reads its neighbours in the stages on either side
  const Word corrected = skew_step(corrected_, aligned_, delayed_, active);
  const Word gained = gain_step(input_, active, bypass);

  Word captured;
  captured.valid = adc_valid;
  for (int lane = 0; lane < kLanes; ++lane) {
    captured.x[lane] =
        adc_valid ? sign_extend(static_cast<uint32_t>(adc[lane]), kSampleBits)
                  : 0;
  }

  output_ = corrected_;
  corrected_ = corrected;
  aligned_ = delayed_;
  delayed_ = gained_;
  gained_ = gained;
  input_ = captured;
}

}  // namespace tic
