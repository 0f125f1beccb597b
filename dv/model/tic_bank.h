// Coefficient bank and mode sequencer, stepped per command
#ifndef TIC_BANK_H
#define TIC_BANK_H

#include <cstdint>

#include "tic_model.h"

namespace tic {

// Modes
constexpr int kModeFreeze = 0;
constexpr int kModeTrack = 1;
constexpr int kModeBypass = 2;
constexpr int kModeForeground = 3;

// CMD bits
constexpr uint32_t kCmdCommit = 1u << 0;
constexpr uint32_t kCmdSoftReset = 1u << 1;
constexpr uint32_t kCmdSnapshot = 1u << 2;
constexpr uint32_t kCmdRelease = 1u << 3;
constexpr uint32_t kCmdRestore = 1u << 4;
constexpr uint32_t kCmdMask = 0x1Fu;

class CoefBank {
 public:
  void reset();

  int32_t shadow(CoefKind kind, int lane) const;
  int32_t active(CoefKind kind, int lane) const;
  const CoefSet& active_set() const { return active_; }

  // Stores the low bits of value that fit the field, sign-extended
  void write_shadow(CoefKind kind, int lane, int32_t value);

  // Commit copies and reload
  void load_active_offset_gain();
  void load_active_skew();
  void reload_shadow();

  // Coefficient `index` (0..47, CRC order) as it enters the CRC
  uint16_t shadow_crc_word(int index) const;
  uint16_t active_crc_word(int index) const;

 private:
  CoefSet shadow_;
  CoefSet active_;
};

class Sequencer {
 public:
  // What a transfer completing without error asks of the sequencer
  struct Request {
    bool mode_write = false;
    uint32_t mode_request = 0;
    bool restore_crc_write = false;
    uint32_t restore_crc = 0;
    uint32_t command = 0;  // at most one bit set
    bool shadow_write = false;
    CoefKind kind = kOffset;
    int lane = 0;
    int32_t value = 0;
  };

  struct Events {
    bool restore_error = false;
    bool restore_match = false;
  };

  void reset();

  // Registers and STATUS as they read in this cycle
  int mode() const { return mode_; }
  uint32_t mode_request() const { return mode_request_; }
  bool mode_pending() const {
    return mode_request_ != static_cast<uint32_t>(mode_);
  }
  bool commit_busy() const;
  bool restore_busy() const { return restore_phase_ != 0; }
  bool snap_lock() const { return snap_lock_; }
  bool snap_valid() const { return snap_valid_; }
  uint32_t snap_crc() const { return snap_crc_; }
  uint32_t restore_crc() const { return restore_crc_; }
  bool soft_reset_pending() const { return soft_reset_pending_; }

  bool bypass() const { return mode_ == kModeBypass; }
  bool snapshot_in_flight() const { return snap_phase_ != 0; }
  int snapshot_age() const { return snap_abandoned_ ? 0 : snap_phase_; }

  // Host writes to SHADOW, CMD and MODE_REQ wait while this is set. A loop
  // commit holds them in its own cycle a too, which COMMIT_BUSY does not show.
  bool writes_held() const {
    return commit_busy() || restore_busy() || loop_commit_due_;
  }

  // Coefficient reads and byte-merged SHADOW writes wait while a CRC walk
  // holds the read port
  bool bank_port_busy() const;

  // The design may show the port either way in this cycle
  bool bank_port_bounded() const;

  // One clock edge, with the request of the transfer completing in this
  // cycle. The mode in force does not change while a loop update is busy.
  Events clock(const Request& request, CoefBank& bank, bool update_busy);

  // The loop's commit takes effect in the current cycle, known before its
  // edge
  void set_loop_commit_due(bool due) { loop_commit_due_ = due; }

  // The loop's commit takes effect in this cycle, as a COMMIT would
  void start_loop_commit() { commit_phase_ = 1; }

 private:
  // Command timing, counted in cycles after the completing cycle a
  static constexpr int kCommitSkewPhase = 4;      // skews loaded at end of a+4
  static constexpr int kRestoreDecidePhase = 49;  // restore decided in a+49
  static constexpr int kSnapWalkFirst = 2;        // walk reads a+2..a+49
  static constexpr int kSnapDonePhase = 51;       // SNAP_CRC shows from a+52

  // A snapshot walk of 48 cycles may start from a+1 to a+4, so only a+4 to
  // a+48 are certain
  static constexpr int kSnapWalkEarliest = 1;
  static constexpr int kSnapWalkLatest = 4;

  int mode_ = kModeFreeze;
  uint32_t mode_request_ = kModeFreeze;
  uint32_t restore_crc_ = 0;
  uint32_t snap_crc_ = 0;
  bool snap_lock_ = false;
  bool snap_valid_ = false;
  bool snap_abandoned_ = false;

  int commit_phase_ = 0;
  int restore_phase_ = 0;
  uint32_t restore_crc_acc_ = 0;
  int snap_phase_ = 0;
  uint32_t snap_crc_acc_ = 0;
  bool release_pending_ = false;
  bool soft_reset_pending_ = false;
  bool loop_commit_due_ = false;

  bool restore_matches() const;
  bool restore_walking() const;
  bool snapshot_walking() const;
  void abandon_snapshot();
  void step_commit(CoefBank& bank);
  void step_restore(CoefBank& bank, Events& events);
  void step_snapshot(const CoefBank& bank);
  void start_command(uint32_t command);
};

}  // namespace tic

#endif  // TIC_BANK_H
