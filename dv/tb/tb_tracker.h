// Host operations that keep the independent expectations in step
#pragma once

#include <cstdint>
#include <memory>

#include "tb_bench.h"
#include "tb_check.h"

namespace tb {

extern const unsigned kModes[4];
const char* mode_name(unsigned mode);

// Polls STATUS until SNAP_VALID, failing once the bound of the walk has passed
void wait_snap_valid(Env& env, Host& host, uint64_t snapshot_done);

// Tracks the bank and the mode as the specification says they evolve, and
// tells the reference path which set corrects each input word.
class Tracker {
 public:
  explicit Tracker(Bench& bench);

  Bench& bench;
  Env& env;
  Host& host;
  RefPath ref;
  BypassCheck bypass;

  tic::CoefSet active;
  tic::CoefSet shadow;
  unsigned mode;

  // Last cycle of the commit window or restore check known to be in flight
  uint64_t busy_until = 0;

  ApbResult set_mode(unsigned next);
  ApbResult request_mode(unsigned next);
  ApbResult write_shadow(tic::CoefKind kind, int lane, int32_t value);
  void load(const tic::CoefSet& set);
  void load_some(const tic::CoefSet& set, double share);
  ApbResult commit();
  ApbResult restore(bool good_crc);
  ApbResult soft_reset();

  // Steps until every commit in flight shows in the ACTIVE registers
  void settle();

  // Readback of both copies against the tracked values
  void check_bank(const std::string& what);

  // After rst_n
  void after_reset();

  // Checks that a held write did not complete inside a commit window or check
  void check_held(const ApbResult& result, const std::string& what) const;

  // A set that stays inside the specified correction range
  tic::CoefSet specified_set();

 private:
  void correct_from(uint64_t input_cycle);
};

}  // namespace tb
