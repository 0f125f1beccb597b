// Pecos-TIADC reference model, cycle-accurate at the ports

#include "tic_model.h"

#include "tic_bank.h"
#include "tic_datapath.h"
#include "tic_regfile.h"

namespace tic {

struct Model::State {
  PortIn in;
  CorrectionPath datapath;
  CoefBank bank;
  Sequencer sequencer;
  RegisterFile registers;
  CalibrationStatus calibration;
  uint64_t cycle = 0;
  int port_choice = -1;   // the design's port state in a bounded cycle
  int previous_age = 0;   // snapshot_age() of the cycle before

  void reset() {
    datapath.reset();
    bank.reset();
    sequencer.reset();
    registers.reset();
    calibration = CalibrationStatus{};
    previous_age = 0;
  }

  RegisterFile::Access decode() const {
    RegisterFile::Port port;
    port.busy = sequencer.bank_port_busy();
    port.bounded = sequencer.bank_port_bounded();
    port.choice = port_choice;
    return registers.decode(in, sequencer, bank, calibration, port);
  }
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
  ++s.cycle;

  // Synchronous reset of everything, which also flushes the pipeline
  if (!s.in.rst_n) {
    s.reset();
    s.port_choice = -1;
    return;
  }

  const RegisterFile::Access access = s.decode();
  s.port_choice = -1;
  s.previous_age = s.sequencer.snapshot_age();
  const bool clean = access.ready && !access.error;

  s.datapath.clock(s.in.adc_valid, s.in.adc, s.bank.active_set(),
                   s.sequencer.bypass());
  const Sequencer::Events events = s.sequencer.clock(
      clean ? access.request : Sequencer::Request{}, s.bank);
  s.registers.clock(access, events, s.calibration);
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
  return state_->in.rst_n && state_->sequencer.bank_port_bounded();
}

bool Model::port_access() const {
  return state_->in.rst_n && state_->decode().port_question;
}

int Model::port_age() const {
  const State& s = *state_;
  return s.in.pwrite ? s.sequencer.snapshot_age() : s.previous_age;
}

bool Model::prdata_predicted() const {
  return state_->decode().rdata_predicted;
}

void Model::follow_port(bool busy) { state_->port_choice = busy ? 1 : 0; }

}  // namespace tic
