#include "tb_env.h"

#include <cstdio>
#include <sstream>

#include "Vtic_top.h"
#include "tic_regs.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr unsigned kHistory = 64;
constexpr unsigned kSampleBits = 12;
constexpr unsigned kOutBits = 14;
constexpr uint64_t kResetLow = 8;

// The snapshot walk ends no later than this many cycles after the command
constexpr uint64_t kSnapshotBound = 52;

template <typename Wide>
void put_field(Wide& wide, unsigned lsb, unsigned width, uint32_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned position = lsb + bit;
    uint32_t& word = wide[position / 32];
    const uint32_t mask = 1u << (position % 32);
    word = ((value >> bit) & 1u) ? (word | mask) : (word & ~mask);
  }
}

template <typename Wide>
uint32_t get_field(const Wide& wide, unsigned lsb, unsigned width) {
  uint32_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned position = lsb + bit;
    value |= ((wide[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

}  // namespace

void fail(const std::string& message) { throw TestFailure(message); }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

bool Options::has(const std::string& key) const { return plusargs.count(key) != 0; }

std::string Options::text(const std::string& key) const {
  const auto found = plusargs.find(key);
  if (found == plusargs.end()) fail("plusarg +" + key + "=<value> is required");
  return found->second;
}

uint64_t Options::number(const std::string& key, uint64_t fallback) const {
  const auto found = plusargs.find(key);
  if (found == plusargs.end()) return fallback;
  try {
    size_t used = 0;
    const uint64_t value = std::stoull(found->second, &used, 0);
    if (used != found->second.size()) throw std::invalid_argument(key);
    return value;
  } catch (const std::exception&) {
    fail("plusarg +" + key + " is not a number: " + found->second);
  }
}

Env::Env(const Options& options_in)
    : options(options_in), rng(options_in.seed), context_(new VerilatedContext) {
  // Random initial state of every register, tied to the test seed
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);

  // A failed checker assertion ends the test with a FAIL line, not an abort
  context_->fatalOnError(false);
  if (options.argc > 0) context_->commandArgs(options.argc, options.argv);

  // +trace=<first>:<last> lists the bus transfers and resets of those cycles
  if (options.has("trace")) {
    const std::string range = options.text("trace");
    const size_t colon = range.find(':');
    trace_from_ = std::stoull(range.substr(0, colon));
    trace_to_ = colon == std::string::npos ? UINT64_MAX : std::stoull(range.substr(colon + 1));
  }
  top_.reset(new Vtic_top(context_.get()));
  in.rst_n = false;
  drive();
  top_->clk = 0;
  top_->eval();
}

Env::~Env() {
  if (!finished_) top_->final();
}

void Env::finish() {
  finished_ = true;
  top_->final();
  if (context_->gotError()) fail("RTL checker failed at the end of the run (message above)");
}

const Cycle& Env::past(unsigned age) const {
  if (age >= history_.size()) fail("testbench looked back further than its history");
  return history_[history_.size() - 1 - age];
}

void Env::drive() {
  top_->rst_n = in.rst_n;
  top_->adc_valid = in.adc_valid;
  for (int k = 0; k < tic::kLanes; ++k) {
    put_field(top_->adc_data, kSampleBits * k, kSampleBits, static_cast<uint32_t>(in.adc[k]));
  }
  top_->rx_window = in.rx_window;
  top_->agc_step = in.agc_step;
  top_->psel = in.psel;
  top_->penable = in.penable;
  top_->pwrite = in.pwrite;
  top_->paddr = in.paddr & 0xFFFu;
  top_->pwdata = in.pwdata;
  top_->pstrb = in.pstrb & 0xFu;
  top_->pprot = in.pprot & 0x7u;
}

void Env::sample(tic::PortOut& seen) const {
  seen.out_valid = top_->out_valid;
  for (int k = 0; k < tic::kLanes; ++k) {
    seen.out[k] = sign_extend(get_field(top_->out_data, kOutBits * k, kOutBits), kOutBits);
  }
  seen.irq = top_->irq;
  seen.pready = top_->pready;
  seen.pslverr = top_->pslverr;
  seen.prdata = top_->prdata;
}

void Env::step() {
  if (cycle_ >= limit_) {
    fail("watchdog: no result after " + std::to_string(limit_) + " cycles");
  }
  for (const Entry& driver : drivers_) driver.hook(*this);
  in.rst_n = !reset_at(cycle_);
  if (!comparing_ && low_run_ >= kResetLow) comparing_ = true;

  // Inputs with the clock low, then both sides see the same cycle
  drive();
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  Cycle now;
  now.number = cycle_;
  now.in = in;
  now.expected = model.eval(in);
  sample(now.seen);
  now.compared = comparing_;
  if (history_.size() == kHistory) history_.pop_front();
  history_.push_back(now);
  if (comparing_) {
    compare(now);
    ++compared_cycles_;
  }
  track_snapshot(now);
  if (now.number >= trace_from_ && now.number <= trace_to_) trace(now);

  // Rising edge
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  model.tick();
  low_run_ = in.rst_n ? 0 : low_run_ + 1;
  ++cycle_;
  if (context_->gotError()) {
    fail("cycle " + std::to_string(cycle_ - 1) + ": RTL checker assertion failed (message above)");
  }
  if (context_->gotFinish())
    fail("cycle " + std::to_string(cycle_ - 1) + ": the RTL called $finish");

  for (size_t i = 0; i < monitors_.size(); ++i) monitors_[i].hook(*this);
}

void Env::step(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) step();
}

void Env::compare(const Cycle& now) {
  const tic::PortOut& expected = now.expected;
  const tic::PortOut& seen = now.seen;
  auto mismatch = [&](const std::string& signal, int64_t want, int64_t got, bool as_hex) {
    std::ostringstream text;
    text << "cycle " << now.number << ": " << signal << " expected ";
    if (as_hex) {
      text << hex(static_cast<uint32_t>(want)) << " seen " << hex(static_cast<uint32_t>(got));
    } else {
      text << want << " seen " << got;
    }
    fail(text.str());
  };

  if (seen.out_valid != expected.out_valid) {
    mismatch("out_valid", expected.out_valid, seen.out_valid, false);
  }
  for (int k = 0; k < tic::kLanes; ++k) {
    if (seen.out[k] != expected.out[k]) {
      mismatch("out_data lane " + std::to_string(k), expected.out[k], seen.out[k], false);
    }
  }
  if (seen.irq != expected.irq) mismatch("irq", expected.irq, seen.irq, false);

  const ApbRelax loose = relax(now);
  if (!loose.pready && seen.pready != expected.pready) {
    mismatch("pready", expected.pready, seen.pready, false);
  }
  if (!loose.pready && seen.pslverr != expected.pslverr) {
    mismatch("pslverr", expected.pslverr, seen.pslverr, false);
  }
  const bool read_done = now.in.psel && now.in.penable && !now.in.pwrite && seen.pready;
  if (read_done && expected.pready && !loose.prdata) {
    const uint32_t mask = loose.prdata_mask;
    if ((seen.prdata & mask) != (expected.prdata & mask)) {
      mismatch("prdata (paddr " + hex(now.in.paddr) + ")", expected.prdata & mask,
               seen.prdata & mask, true);
    }
  }

  // A read the snapshot walk may hold elsewhere still returns the register's value
  bool active = false;
  tic::CoefKind kind = tic::kOffset;
  int lane = 0;
  if (loose.pready && read_done && coef_register(now.in.paddr, &active, &kind, &lane)) {
    const int32_t value = active ? model.active(kind, lane) : model.shadow(kind, lane);
    if (seen.prdata != static_cast<uint32_t>(value)) {
      mismatch("prdata (paddr " + hex(now.in.paddr) + ", read held by the snapshot walk)",
               static_cast<uint32_t>(value), seen.prdata, true);
    }
  }

  // Port rules checked without the model
  if (!read_done && seen.prdata != 0) {
    mismatch("prdata outside a completing read", 0, seen.prdata, true);
  }
  if (seen.pslverr && !(now.in.psel && now.in.penable && seen.pready)) {
    mismatch("pslverr outside a completing cycle", 0, 1, false);
  }
  if (seen.pready && !(now.in.psel && now.in.penable && now.in.rst_n)) {
    mismatch("pready outside an access phase or in reset", 0, 1, false);
  }
  for (int k = 0; k < tic::kLanes && !seen.out_valid; ++k) {
    if (seen.out[k] != 0) {
      mismatch("out_data lane " + std::to_string(k) + " with out_valid low", 0, seen.out[k], false);
    }
  }
}

ApbRelax Env::relax(const Cycle& now) const {
  ApbRelax loose;
  if (!snapshot_seen_ || now.number <= snapshot_done_ ||
      now.number >= snapshot_done_ + kSnapshotBound) {
    return loose;
  }
  const uint32_t addr = now.in.paddr & 0xFFCu;
  if (addr == TIC_REG_STATUS) {
    loose.prdata_mask = ~TIC_STATUS_SNAP_VALID;
  } else if (addr == TIC_REG_SNAP_CRC) {
    loose.prdata = true;
  } else if (coef_register(addr, nullptr, nullptr, nullptr)) {
    loose.pready = true;
    loose.prdata = true;
  }
  return loose;
}

void Env::track_snapshot(const Cycle& now) {
  // Any clean CMD write with the SNAPSHOT bit counts, whatever its strobes
  const tic::PortIn& bus = now.in;
  if (bus.rst_n && bus.psel && bus.penable && bus.pwrite && now.seen.pready && !now.seen.pslverr &&
      (bus.paddr & 0xFFCu) == TIC_REG_CMD && (bus.pwdata & TIC_CMD_SNAPSHOT) != 0) {
    snapshot_seen_ = true;
    snapshot_done_ = now.number;
  }
}

void Env::trace(const Cycle& now) const {
  const tic::PortIn& bus = now.in;
  if (!bus.rst_n) {
    std::fprintf(stderr, "%8llu rst_n low\n", static_cast<unsigned long long>(now.number));
    return;
  }
  if (bus.psel && bus.penable && now.seen.pready) {
    std::fprintf(stderr, "%8llu %s %03x %s strb %x -> %s%s (model mode %d)\n",
                 static_cast<unsigned long long>(now.number), bus.pwrite ? "write" : "read ",
                 bus.paddr, hex(bus.pwdata).c_str(), bus.pstrb, hex(now.seen.prdata).c_str(),
                 now.seen.pslverr ? " PSLVERR" : "", model.mode());
  }
}

bool Env::reset_at(uint64_t cycle) const {
  for (const auto& range : resets_) {
    if (cycle >= range.first && cycle < range.first + range.second) return true;
  }
  return false;
}

void Env::schedule_reset(uint64_t first, uint64_t count) {
  if (first < cycle_) fail("testbench scheduled a reset in the past");
  resets_.emplace_back(first, count);
}

void Env::reset(uint64_t count) {
  schedule_reset(cycle_, count);
  step(count);
}

int Env::add_driver(Hook hook) {
  drivers_.push_back({next_id_, std::move(hook)});
  return next_id_++;
}

int Env::add_monitor(Hook hook) {
  monitors_.push_back({next_id_, std::move(hook)});
  return next_id_++;
}

void Env::remove(int id) {
  for (auto* list : {&drivers_, &monitors_}) {
    for (auto entry = list->begin(); entry != list->end(); ++entry) {
      if (entry->id == id) {
        list->erase(entry);
        return;
      }
    }
  }
}

uint64_t Env::uniform(uint64_t low, uint64_t high) {
  return std::uniform_int_distribution<uint64_t>(low, high)(rng);
}

int64_t Env::uniform_signed(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

bool Env::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

}  // namespace tb
