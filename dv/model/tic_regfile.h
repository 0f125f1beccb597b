// Register file, stepped per APB transfer
#ifndef TIC_REGFILE_H
#define TIC_REGFILE_H

#include <array>
#include <cstdint>

#include "tic_bank.h"
#include "tic_model.h"

namespace tic {

class Statistics;

// What the calibration side shows the registers
struct CalibrationStatus {
  std::array<uint32_t, 3> health{};
  uint32_t update_count = 0;
  uint32_t window_count = 0;
  uint32_t gear = 0;
  bool update_busy = false;
  uint32_t irq_events = 0;  // IRQ_STATUS bits raised in this cycle
  const Statistics* statistics = nullptr;  // STAT_* window
};

class RegisterFile {
 public:
  // The bank's read port as a transfer sees it
  struct Port {
    bool busy = false;     // in this cycle, as the model's walk has it
    bool bounded = false;  // the design may show this cycle either way
    int choice = -1;       // the design's state in the bounded cycle that the
                           // outputs of this cycle depend on, -1 if not given
  };

  // An APB access phase as decoded in the current cycle
  struct Access {
    bool ready = false;  // completes in this cycle
    bool error = false;
    bool write = false;
    uint32_t rdata = 0;
    Sequencer::Request request;  // only for a write that completes cleanly
    int config_index = -1;       // configuration register written, if any
    uint32_t config_value = 0;
    bool irq_enable_write = false;
    uint32_t irq_enable = 0;
    uint32_t irq_clear = 0;
    bool port_wait = false;  // held only while the bank's read port is busy
    bool port_question = false;  // outputs depend on a bounded port state

    // A read that does not complete in this cycle, and the data it takes
    // here unless the port holds it
    bool read_pending = false;
    bool read_taken = false;
    bool read_bounded = false;
    uint32_t read_value = 0;
    bool read_error = false;
  };

  void reset();

  // A read with read_held set does not complete in this cycle and takes its
  // data again, as a STAT_P or STAT_R read does while the lane RAM port is
  // not free
  Access decode(const PortIn& in, const Sequencer& sequencer,
                const CoefBank& bank, const CalibrationStatus& calibration,
                const Port& port, bool read_held) const;

  // One clock edge with the access decoded for this cycle
  void clock(const Access& access, const Sequencer::Events& events,
             const CalibrationStatus& calibration);

  bool irq() const { return irq_; }

  // Configuration register at `offset` as it stands, zero if there is none
  uint32_t config(uint32_t offset) const;

 private:
  // Read-write configuration registers from UPDATE_CFG to DIV_CFG
  struct ConfigField {
    uint32_t offset;
    uint32_t mask;
    uint32_t reset;
  };
  static constexpr int kConfigRegs = 15;
  static const std::array<ConfigField, kConfigRegs> kConfig;

  std::array<uint32_t, kConfigRegs> config_{};
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  bool irq_ = false;

  // PRDATA register: the read in progress and the data it took in the
  // cycle before, if the port let it
  bool read_pending_ = false;
  bool read_taken_ = false;
  bool read_bounded_ = false;
  uint32_t read_value_ = 0;
  bool read_error_ = false;

  static int config_index(uint32_t offset);
  uint32_t read(uint32_t offset, const Sequencer& sequencer,
                const CoefBank& bank, const CalibrationStatus& calibration,
                bool& mapped) const;
  void write(uint32_t offset, uint32_t wdata, uint32_t byte_mask,
             const Sequencer& sequencer, const CoefBank& bank,
             Access& access) const;
};

}  // namespace tic

#endif  // TIC_REGFILE_H
