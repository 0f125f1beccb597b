// Pecos-TIADC reference model, cycle-accurate at the ports
//
// Build tic_model.cpp, tic_arith.cpp, tic_datapath.cpp, tic_bank.cpp,
// tic_regfile.cpp and tic_stats_model.cpp from this folder together with the
// testbench.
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

class Statistics;
class LoopEngine;

// Exact and bounded outputs
//
// Every output is exact in every cycle after a reset, except around the
// snapshot walk, whose start and end are only bounded. Compare these with a
// window. For a SNAPSHOT that completes in cycle a:
//   * The walk reads the bank in 48 consecutive cycles. It cannot start
//     before a+1 and must end by a+51 to load SNAP_CRC by a+52, so it starts
//     somewhere from a+1 to a+4. The model walks from a+2 to a+49.
//   * STATUS.SNAP_VALID and the new SNAP_CRC: the model shows them from
//     a+52, the specified bound. The design may show them from the cycle
//     after its walk ends. The CRC value itself is exact.
//   * Transfers that wait on the bank's read port (SHADOW and ACTIVE reads,
//     and SHADOW writes with exactly one of PSTRB[1:0] high) are held
//     exactly from a+4 to a+48. From a+1 to a+3 and from a+49 to a+51 the
//     design may hold or let them through, and port_bounded() is true. A
//     write shows the choice in the same cycle. A read takes its data in the
//     first cycle the port lets it and completes in the next, so it shows
//     the choice one cycle later. The data and PSLVERR of such a transfer
//     are exact once it completes.
//   * A RELEASE or soft reset that acts during the walk leaves the rest of
//     the walk bounded, because the specification does not say whether the
//     walk stops.
// The testbench passes the design's choice to follow_port(), so that a
// transfer completes in the model when it does in the design, and checks
// that the choices form one walk. snapshot_in_flight() is true from a+1 to
// a+51, and snapshot_age() counts those cycles from 1 while the walk is not
// abandoned. STATUS.SNAP_LOCK (from a+2), RELEASE, the restore check (its
// reads are held exactly from a+1 to a+48) and its commit are exact.
//
// The loop engine is modelled per update (see LoopEngine). Its commit, the
// commit window, UPDATE_BUSY, UPDATE_COUNT, HEALTH_*, GEAR, the monitors,
// the starvation counter and their IRQ_STATUS bits are exact, except that an
// update with more than six snapshot walks in a slot takes its commit cycle
// from the design (loop_commit_open() below). While an
// update runs, from n_last + 48 to n_last + 1023, the engine may read the
// bank at any time, so coefficient transfers are bounded as in the snapshot
// walk, and the SHADOW registers are open while it writes them. REASON is
// open in the one cycle in which a commit starts to wait for the snapshot
// lock. read_bound() gives these bounds.
//
// The statistics registers and WINDOW_COUNT are exact only once the words
// that change them have settled, so read_checked() tells whether the data of
// the read completing in this cycle is fixed. Like every read, a statistics
// read takes its data one cycle before it completes. A STAT_P or STAT_R read
// waits at least two cycles and then for the lane RAM port, whose
// arbitration is bounded, not fixed. stat_port_bounded() is true while such
// a read may complete or be held, which is while a window or the loop
// engine may use the port and at most 192 cycles from the start of the
// access phase. follow_stat_port() makes the model take the design's choice
// until the next tick(). The model's own choice completes it after exactly
// two wait states. stat_pair_waited() counts the cycles since the access
// phase of a STAT_P or STAT_R read began, and is -1 for any other transfer.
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
  int snapshot_age() const;

  // The bank's read port in a bounded cycle. port_access() tells whether the
  // outputs for the transfer last given to eval() depend on the port state
  // of a bounded cycle, which is this cycle for a write and the cycle before
  // for a read. port_age() gives snapshot_age() of that cycle, and
  // follow_port() makes the model take the design's state of it until the
  // next tick(). Call eval() again for the outputs with that state.
  bool port_bounded() const;
  bool port_access() const;
  int port_age() const;
  void follow_port(bool busy);

  // Loop engine, and the read data it leaves open for a read that takes
  // its data in cycle `taken`: only the bits of `mask` are exact
  struct ReadBound {
    uint32_t mask = 0xFFFFFFFFu;
  };
  const LoopEngine& loop() const;
  ReadBound read_bound(uint32_t offset, uint64_t taken) const;

  // An update with more than six snapshot walks in a slot may commit late.
  // loop_commit_open() tells whether the current cycle is one the commit
  // may still wait in, and follow_loop_commit() makes the model take the
  // design's choice of it until the next tick(). Call eval() again after it.
  bool loop_commit_open() const;
  void follow_loop_commit(bool take);

  // Statistics registers
  const Statistics& statistics() const;
  bool read_checked() const;
  bool stat_port_bounded() const;
  void follow_stat_port(bool busy);
  int64_t stat_pair_waited() const;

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
double diff_gain_weighted_error(double k);

}  // namespace tic

#endif  // TIC_MODEL_H
