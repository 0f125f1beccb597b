// Pecos-TIADC reference model, cycle-accurate at the ports

#include "tic_model.h"

#include "../../sw/tic_regs.h"
#include "tic_arith.h"
#include "tic_bank.h"
#include "tic_datapath.h"
#include "tic_loop_model.h"
#include "tic_regfile.h"
#include "tic_stats_model.h"

namespace tic {

namespace {

constexpr uint32_t kAddressMask = 0xFFCu;
constexpr uint64_t kStatPairWaits = 2;

bool stat_pair_offset(uint32_t offset) {
  return offset >= kStatPairBase && offset < kStatLaneSumBase;
}

}  // namespace

struct Model::State {
  PortIn in;
  CorrectionPath datapath;
  CoefBank bank;
  Sequencer sequencer;
  RegisterFile registers;
  CalibrationStatus calibration;
  Statistics statistics;
  LoopEngine loop;
  uint64_t cycle = 0;
  int port_choice = -1;   // the design's port state in a bounded cycle
  int commit_choice = -1;  // the design's loop commit in an open cycle
  int previous_age = 0;   // snapshot_age() of the cycle before

  // Access phase in progress and the lane RAM port as the design shows it
  bool access_open = false;
  uint64_t access_start = 0;
  int stat_port_choice = -1;

  void reset() {
    datapath.reset();
    bank.reset();
    sequencer.reset();
    registers.reset();
    statistics.reset();
    loop.reset();
    calibration = CalibrationStatus{};
    calibration.statistics = &statistics;
    previous_age = 0;
    access_open = false;
  }

  uint64_t access_since() const { return access_open ? access_start : cycle; }

  bool stat_pair_read() const {
    return in.rst_n && in.psel && in.penable && !in.pwrite &&
           stat_pair_offset(in.paddr & kAddressMask);
  }

  // Cycles since the access phase of a STAT_P or STAT_R read began, or -1
  int64_t stat_pair_waited() const {
    return stat_pair_read() ? static_cast<int64_t>(cycle - access_since()) : -1;
  }

  // The read is held for its two wait states, then while a window or the
  // loop engine may use the lane RAM port, and never past the bound
  bool stat_pair_bounded() const {
    const int64_t waited = stat_pair_waited();
    return waited >= static_cast<int64_t>(kStatPairWaits) &&
           waited < static_cast<int64_t>(kPairReadLimit) &&
           statistics.port_may_be_busy(cycle);
  }

  // The loop engine may read the bank at any time in its update
  bool bank_port_bounded() const {
    return sequencer.bank_port_bounded() || loop.bank_port_bounded(cycle);
  }

  RegisterFile::Access decode() const {
    RegisterFile::Port port;
    port.busy = sequencer.bank_port_busy();
    port.bounded = bank_port_bounded();
    port.choice = port_choice;

    // A STAT_P or STAT_R read waits two cycles and then for the lane RAM
    // port, and takes its data again in every cycle it is held
    const int64_t waited = stat_pair_waited();
    const bool stat_pair_held =
        waited >= 0 && (waited < static_cast<int64_t>(kStatPairWaits) ||
                        (stat_pair_bounded() && stat_port_choice > 0));
    return registers.decode(in, sequencer, bank, calibration, port,
                            stat_pair_held);
  }

  Statistics::Config capture_config() const {
    Statistics::Config config;
    config.log_windows = registers.config(TIC_REG_UPDATE_CFG) &
                         TIC_UPDATE_CFG_LOG_WINDOWS_MASK;
    config.qual_level = registers.config(TIC_REG_QUAL_LEVEL);
    const uint32_t holdoff = registers.config(TIC_REG_HOLDOFF);
    config.agc_holdoff = (holdoff >> TIC_HOLDOFF_AGC_LSB) & 0xFFFFu;
    config.rx_holdoff = (holdoff >> TIC_HOLDOFF_RX_LSB) & 0xFFFFu;
    return config;
  }

  LoopConfig loop_config() const {
    return LoopConfig::from_registers(
        [this](uint32_t offset) { return registers.config(offset); });
  }

  void show_calibration() {
    for (int loop_index = 0; loop_index < kLoops; ++loop_index) {
      calibration.health[loop_index] = loop.health(loop_index);
    }
    calibration.update_count = loop.update_count();
    calibration.gear = loop.gear();
    calibration.update_busy = loop.busy();
    calibration.window_count = statistics.window_count();
  }

  // The loop's commit is known before the edge of its cycle. The word taken
  // in at that edge can only end an accumulation, whose commit is 8192
  // cycles on.
  void show_loop_commit() {
    sequencer.set_loop_commit_due(
        loop.commit_due(cycle, statistics, sequencer.snap_lock() || loop_held(),
                        sequencer.soft_reset_pending()));
  }

  // The design's last phase has not ended in an open cycle
  bool loop_held() const { return commit_choice == 0 && loop.commit_open(cycle); }
};

Model::Model() : state_(std::make_unique<State>()) { state_->reset(); }

Model::~Model() = default;
Model::Model(Model&&) noexcept = default;
Model& Model::operator=(Model&&) noexcept = default;

PortOut Model::eval(const PortIn& in) {
  State& s = *state_;
  s.in = in;

  PortOut out;
  out.out_valid = s.datapath.out_valid();
  out.out = s.datapath.out();
  out.irq = s.registers.irq();

  const RegisterFile::Access access = s.decode();
  out.pready = access.ready;
  out.pslverr = access.ready && access.error;
  out.prdata = access.ready ? access.rdata : 0;
  return out;
}

void Model::tick() {
  State& s = *state_;
  const uint64_t now = s.cycle;

  // Synchronous reset of everything, which also flushes the pipeline
  if (!s.in.rst_n) {
    s.reset();
    s.port_choice = -1;
    s.stat_port_choice = -1;
    ++s.cycle;
    return;
  }

  const RegisterFile::Access access = s.decode();
  const bool loop_held = s.loop_held();
  ++s.cycle;
  s.port_choice = -1;
  s.commit_choice = -1;
  s.stat_port_choice = -1;
  s.previous_age = s.sequencer.snapshot_age();
  const bool clean = access.ready && !access.error;

  const bool in_access = s.in.psel && s.in.penable;
  if (in_access && !access.ready) {
    if (!s.access_open) s.access_start = now;
    s.access_open = true;
  } else {
    s.access_open = false;
  }

  // What the capture side sees in this cycle, before the edge
  Statistics::Inputs capture;
  capture.adc_valid = s.in.adc_valid;
  capture.adc = s.in.adc;
  capture.rx_window = s.in.rx_window;
  capture.agc_step = s.in.agc_step;
  capture.out = s.datapath.out();
  capture.track = s.sequencer.mode() == kModeTrack;
  capture.soft_reset = s.sequencer.soft_reset_pending();
  capture.snap_lock = s.sequencer.snap_lock();
  capture.program_late = loop_held;
  capture.config = s.capture_config();

  // What the loop engine sees in this cycle
  LoopEngine::Inputs loop;
  loop.statistics = &s.statistics;
  loop.track = capture.track;
  loop.soft_reset = capture.soft_reset;
  loop.snap_lock = capture.snap_lock;
  loop.snapshot_in_flight = s.sequencer.snapshot_in_flight();
  loop.config = s.loop_config();
  loop.active = s.bank.active_set();
  const bool update_busy = s.loop.busy();

  s.datapath.clock(s.in.adc_valid, s.in.adc, s.bank.active_set(),
                   s.sequencer.bypass());
  const Sequencer::Events events = s.sequencer.clock(
      clean ? access.request : Sequencer::Request{}, s.bank, update_busy);

  capture.track_next = s.sequencer.mode() == kModeTrack;
  s.statistics.clock(now, capture);

  loop.track_next = capture.track_next;
  loop.started = s.statistics.started();
  loop.restore_match = events.restore_match;
  if (s.loop.clock(now, loop, s.bank)) s.sequencer.start_loop_commit();
  s.calibration.irq_events = s.loop.irq_events();
  s.registers.clock(access, events, s.calibration);
  s.show_calibration();
  s.show_loop_commit();
}

int32_t Model::active(CoefKind kind, int lane) const {
  return state_->bank.active(kind, lane);
}

int32_t Model::shadow(CoefKind kind, int lane) const {
  return state_->bank.shadow(kind, lane);
}

int Model::mode() const { return state_->sequencer.mode(); }

uint64_t Model::cycle() const { return state_->cycle; }

bool Model::snapshot_in_flight() const {
  return state_->sequencer.snapshot_in_flight();
}

int Model::snapshot_age() const { return state_->sequencer.snapshot_age(); }

bool Model::port_bounded() const {
  return state_->in.rst_n && state_->bank_port_bounded();
}

bool Model::port_access() const {
  return state_->in.rst_n && state_->decode().port_question;
}

// A hold during the loop's update says nothing about the snapshot walk
int Model::port_age() const {
  const State& s = *state_;
  const uint64_t port_cycle = s.in.pwrite ? s.cycle : s.cycle - 1;
  if (s.loop.bank_port_bounded(port_cycle)) return 0;
  return s.in.pwrite ? s.sequencer.snapshot_age() : s.previous_age;
}

void Model::follow_port(bool busy) { state_->port_choice = busy ? 1 : 0; }

bool Model::loop_commit_open() const {
  return state_->in.rst_n && state_->loop.commit_open(state_->cycle);
}

void Model::follow_loop_commit(bool take) {
  state_->commit_choice = take ? 1 : 0;
  state_->show_loop_commit();
}

const Statistics& Model::statistics() const { return state_->statistics; }

const LoopEngine& Model::loop() const { return state_->loop; }

Model::ReadBound Model::read_bound(uint32_t offset, uint64_t taken) const {
  const LoopEngine& loop = state_->loop;
  ReadBound bound;
  offset &= kAddressMask;

  // The shadow bank is open until the loop's writes end
  const uint32_t shadow_base = TIC_REG_SHADOW_OFFSET(0);
  if (offset >= shadow_base && offset < shadow_base + 0x40u * kCoefKinds &&
      loop.shadow_open(taken)) {
    bound.mask = 0;
    return bound;
  }

  // REASON may or may not read 9 in the cycle the commit starts to wait
  const bool health = offset == TIC_REG_HEALTH_OFFSET ||
                      offset == TIC_REG_HEALTH_GAIN ||
                      offset == TIC_REG_HEALTH_SKEW;
  if (health && loop.reason_open(taken)) bound.mask = ~TIC_HEALTH_REASON_MASK;
  return bound;
}

// A statistics read is checked only if its register has been settled since
// the access phase began. A STAT_P or STAT_R read returns the sums as they
// stood when the lane RAM word was read, which is not tied to one cycle of
// the transfer, so we take the whole access phase for every register.
bool Model::read_checked() const {
  const State& s = *state_;
  const uint32_t offset = s.in.paddr & kAddressMask;
  if (!s.in.rst_n || !s.in.psel || !s.in.penable || s.in.pwrite) return true;
  if (offset != kWindowCountOffset && !s.statistics.maps(offset)) return true;
  return s.statistics.exact(offset, s.access_since());
}

bool Model::stat_port_bounded() const { return state_->stat_pair_bounded(); }

int64_t Model::stat_pair_waited() const { return state_->stat_pair_waited(); }

void Model::follow_stat_port(bool busy) {
  state_->stat_port_choice = busy ? 1 : 0;
}

}  // namespace tic
