// Coefficient bank and mode sequencer, stepped per command

#include "tic_bank.h"

#include "tic_arith.h"

namespace tic {

// Coefficient bank

void CoefBank::reset() {
  shadow_ = CoefSet{};
  active_ = CoefSet{};
}

int32_t CoefBank::shadow(CoefKind kind, int lane) const {
  return coef_field(shadow_, kind)[lane];
}

int32_t CoefBank::active(CoefKind kind, int lane) const {
  return coef_field(active_, kind)[lane];
}

void CoefBank::write_shadow(CoefKind kind, int lane, int32_t value) {
  coef_field(shadow_, kind)[lane] =
      sign_extend(static_cast<uint32_t>(value), coef_bits(kind));
}

void CoefBank::load_active_offset_gain() {
  active_.offset = shadow_.offset;
  active_.gain = shadow_.gain;
}

void CoefBank::load_active_skew() { active_.skew = shadow_.skew; }

void CoefBank::reload_shadow() { shadow_ = active_; }

uint16_t CoefBank::shadow_crc_word(int index) const {
  const auto kind = static_cast<CoefKind>(index / kLanes);
  return crc_word(kind, shadow(kind, index % kLanes));
}

uint16_t CoefBank::active_crc_word(int index) const {
  const auto kind = static_cast<CoefKind>(index / kLanes);
  return crc_word(kind, active(kind, index % kLanes));
}

// Sequencer

void Sequencer::reset() { *this = Sequencer{}; }

bool Sequencer::restore_matches() const {
  return restore_phase_ == kRestoreDecidePhase &&
         restore_crc_acc_ == restore_crc_;
}

// A matching restore opens its commit window in the deciding cycle, as if a
// COMMIT had completed the cycle before.
bool Sequencer::commit_busy() const {
  return commit_phase_ != 0 || restore_matches();
}

bool Sequencer::restore_walking() const {
  return restore_phase_ >= 1 && restore_phase_ < kRestoreDecidePhase;
}

bool Sequencer::snapshot_walking() const {
  return snap_phase_ >= kSnapWalkFirst && snap_phase_ < kSnapWalkFirst + kCoefs;
}

bool Sequencer::bank_port_busy() const {
  return restore_walking() || (snapshot_walking() && !snap_abandoned_);
}

// Whether an abandoned walk goes on reading the bank is left open, so the
// rest of its time is bounded too.
bool Sequencer::bank_port_bounded() const {
  if (snap_phase_ == 0) return false;
  return snap_abandoned_ || snap_phase_ < kSnapWalkLatest ||
         snap_phase_ >= kSnapWalkEarliest + kCoefs;
}

// The phase runs on to its end so that the bounded cycles stay known
void Sequencer::abandon_snapshot() {
  snap_lock_ = false;
  snap_valid_ = false;
  if (snap_phase_ != 0) snap_abandoned_ = true;
}

void Sequencer::step_commit(CoefBank& bank) {
  if (commit_phase_ == 0) return;
  if (commit_phase_ == 1) bank.load_active_offset_gain();
  if (commit_phase_ == kCommitSkewPhase) {
    bank.load_active_skew();
    commit_phase_ = 0;
    return;
  }
  ++commit_phase_;
}

void Sequencer::step_restore(CoefBank& bank, Events& events) {
  if (restore_phase_ == 0) return;
  if (restore_walking()) {
    restore_crc_acc_ =
        crc_step(restore_crc_acc_, bank.shadow_crc_word(restore_phase_ - 1));
    ++restore_phase_;
    return;
  }

  // Decide against RESTORE_CRC as it stands in the deciding cycle
  if (restore_matches()) {
    bank.load_active_offset_gain();
    commit_phase_ = 2;
    events.restore_match = true;
  } else {
    bank.reload_shadow();
    events.restore_error = true;
  }
  restore_phase_ = 0;
}

void Sequencer::step_snapshot(const CoefBank& bank) {
  if (snap_phase_ == 0) return;
  if (snap_phase_ == 1 && !snap_abandoned_) snap_lock_ = true;
  if (snapshot_walking()) {
    const int index = snap_phase_ - kSnapWalkFirst;
    snap_crc_acc_ = crc_step(snap_crc_acc_, bank.active_crc_word(index));
  }
  if (snap_phase_ == kSnapDonePhase) {
    if (!snap_abandoned_) {
      snap_crc_ = snap_crc_acc_;
      snap_valid_ = true;
    }
    snap_phase_ = 0;
    snap_abandoned_ = false;
    return;
  }
  ++snap_phase_;
}

void Sequencer::start_command(uint32_t command) {
  switch (command) {
    case kCmdCommit:
      commit_phase_ = 1;
      break;
    case kCmdSoftReset:
      soft_reset_pending_ = true;
      break;
    case kCmdSnapshot:
      snap_phase_ = 1;
      snap_crc_acc_ = kCrcInit;
      snap_abandoned_ = false;
      break;
    case kCmdRelease:
      release_pending_ = true;
      break;
    case kCmdRestore:
      restore_phase_ = 1;
      restore_crc_acc_ = kCrcInit;
      break;
    default:
      break;
  }
}

Sequencer::Events Sequencer::clock(const Request& request, CoefBank& bank,
                                   bool update_busy) {
  Events events;
  const bool blocked = writes_held() || update_busy;
  const uint32_t requested_mode = mode_request_;

  // RELEASE and SOFT_RESET act one cycle after their write
  if (release_pending_) {
    abandon_snapshot();
    release_pending_ = false;
  }
  if (soft_reset_pending_) {
    abandon_snapshot();
    bank.reload_shadow();
    soft_reset_pending_ = false;
  }

  // Walks read the bank before this edge changes it
  step_snapshot(bank);
  step_commit(bank);
  step_restore(bank, events);

  // Host writes
  if (request.shadow_write) {
    bank.write_shadow(request.kind, request.lane, request.value);
  }
  if (request.mode_write) mode_request_ = request.mode_request;
  if (request.restore_crc_write) restore_crc_ = request.restore_crc;
  start_command(request.command);

  // Mode change at the next safe point, with the shadow reload at the same
  // edge when FOREGROUND is entered or left
  if (!blocked && requested_mode != static_cast<uint32_t>(mode_)) {
    const int next_mode = static_cast<int>(requested_mode);
    if ((mode_ == kModeForeground) != (next_mode == kModeForeground)) {
      bank.reload_shadow();
    }
    mode_ = next_mode;
  }
  return events;
}

}  // namespace tic
