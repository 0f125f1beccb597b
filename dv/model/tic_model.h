// Pecos-TIADC reference model, cycle-accurate at the ports
//
// Build tic_model.cpp, tic_arith.cpp, tic_datapath.cpp, tic_bank.cpp and
// tic_regfile.cpp from this folder together with the testbench.
#ifndef TIC_MODEL_H
#define TIC_MODEL_H

#include <array>
#include <cstdint>
#include <memory>

namespace tic {

constexpr int kLanes = 16;

struct PortIn {
  bool rst_n = false;
  bool adc_valid = false;
  std::array<int32_t, kLanes> adc{};  // 12-bit signed, -2048..2047
  bool rx_window = false;
  bool agc_step = false;
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  uint32_t pstrb = 0, pprot = 0;
};

struct PortOut {
  bool out_valid = false;
  std::array<int32_t, kLanes> out{};  // 14-bit signed
  bool irq = false;
  bool pready = false, pslverr = false;
  uint32_t prdata = 0;
};

enum CoefKind { kOffset = 0, kGain = 1, kSkew = 2 };

// Exact and bounded outputs
//
// Every output is exact in every cycle after a reset, except around the
// snapshot walk, whose end is only bounded. Compare these with a window.
// For a SNAPSHOT that completes in cycle a:
//   * STATUS.SNAP_VALID and the new SNAP_CRC: the model shows them from
//     cycle a+52, the specified bound. A walk of one coefficient per cycle
//     can finish no earlier than a+49, so the design may show them first in
//     any cycle from a+49 to a+52. The CRC value itself is exact.
//   * A SHADOW or ACTIVE read whose access phase overlaps the walk: the model
//     holds it with PREADY low from a+2 to a+49 (one coefficient per cycle
//     from the cycle the lock shows). The design may hold such a read in any
//     of the cycles a+1 to a+51, so its completing cycle is bounded, while
//     its data are exact.
// snapshot_in_flight() is true from a+1 to a+51 to help with the window.
// STATUS.SNAP_LOCK (from a+2), RELEASE, the restore check and its commit are
// exact. With no calibration side built, HEALTH_*, UPDATE_COUNT, WINDOW_COUNT,
// GEAR, STATUS.UPDATE_BUSY and the calibration IRQ bits keep their reset
// values.
class Model {
 public:
  Model();
  ~Model();
  Model(Model&&) noexcept;
  Model& operator=(Model&&) noexcept;

  // Outputs in the current cycle for this cycle's inputs (pready, pslverr and
  // prdata may depend on this cycle's APB inputs). Calling it again in the
  // same cycle replaces the inputs and changes no state.
  PortOut eval(const PortIn& in);

  // The rising edge at the end of the current cycle, with the inputs last
  // given to eval()
  void tick();

  // Introspection for tests (state as it stands in the current cycle)
  int32_t active(CoefKind kind, int lane) const;
  int32_t shadow(CoefKind kind, int lane) const;
  int mode() const;        // mode in force
  uint64_t cycle() const;  // cycles since construction
  bool snapshot_in_flight() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

// Pure helpers, usable by tests for independent checks
struct CoefSet {
  std::array<int32_t, kLanes> offset{}, gain{}, skew{};
};

// CRC-32 of the bank over 48 sign-extended 16-bit words
uint32_t bank_crc(const CoefSet& set);

// Mean |D(w)|/(w*256) over 0.02..0.40 fs from the taps
double diff_gain_k();

}  // namespace tic

#endif  // TIC_MODEL_H
