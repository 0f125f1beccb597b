// Correction path, stepped per input word
#ifndef TIC_DATAPATH_H
#define TIC_DATAPATH_H

#include <array>
#include <cstdint>

#include "tic_model.h"

namespace tic {

class CorrectionPath {
 public:
  using Lanes = std::array<int32_t, kLanes>;

  // One word as it moves down the pipeline
  struct Word {
    bool valid = false;
    bool bypass = false;  // decided in the gain stage, applied to the skew
    Lanes x{};
    Lanes u{};
    Lanes r{};
    Lanes y{};
  };

  void reset();

  // One clock edge. The gain stage uses the offsets and gains of `active`
  // and the skew stage its skews, both as they stand in this cycle.
  void clock(bool adc_valid, const Lanes& adc, const CoefSet& active,
             bool bypass);

  bool out_valid() const { return output_.valid; }
  const Lanes& out() const { return output_.y; }

 private:
  // Stage registers: input, three after the gain stage, one after the skew
  // stage and the output register, six in all for the latency of six.
  Word input_;
  Word gained_;
  Word delayed_;
  Word aligned_;
  Word corrected_;
  Word output_;

  static Word gain_step(const Word& word, const CoefSet& active, bool bypass);
  static Word skew_step(const Word& previous, const Word& word,
                        const Word& next, const CoefSet& active);
};

}  // namespace tic

#endif  // TIC_DATAPATH_H
