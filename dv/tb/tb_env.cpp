#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vtic_top.h"
#include "Vtic_top__Dpi.h"
#include "tic_regs.h"
#include "tic_stats_model.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

constexpr unsigned kHistory = 64;
constexpr unsigned kSampleBits = 12;
constexpr unsigned kOutBits = 14;
constexpr uint64_t kResetLow = 8;

// A snapshot walk reads the bank in 48 consecutive cycles. It starts from
// a+1 to a+4 after the SNAPSHOT in cycle a, because SNAP_CRC loads by a+52.
constexpr int kWalkCycles = 48;
constexpr int kWalkEarliest = 1;
constexpr int kWalkLatest = 4;

using testbench::get_field;
using testbench::put_field;

}  // namespace

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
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
  commit_probe_ = svGetScopeFromName("TOP.tic_top.u_loop_commit_probe");
  if (commit_probe_ == nullptr) fail("no loop commit probe bound in tic_top");
  in.rst_n = false;
  drive();
  top_->clk = 0;
  top_->eval();
}

Env::~Env() {
  if (!finished_) top_->final();

  // A failed test writes its counts too, to the file named by
  // +verilator+coverage+file+
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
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
  follow_walk(now);
  follow_stat_port(now);
  follow_loop_commit(now);
  now.compared = comparing_;
  now.snapshot_in_flight = model.snapshot_in_flight();
  now.snapshot_age = model.snapshot_age();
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
  if (seen.pready != expected.pready) mismatch("pready", expected.pready, seen.pready, false);
  if (seen.pslverr != expected.pslverr) {
    mismatch("pslverr", expected.pslverr, seen.pslverr, false);
  }
  const bool read_done = now.in.psel && now.in.penable && !now.in.pwrite && seen.pready;
  if (read_done && !loose.prdata) {
    const uint32_t mask = loose.prdata_mask;
    if ((seen.prdata & mask) != (expected.prdata & mask)) {
      if (read_sink_ != nullptr) {
        read_sink_->push_back("cycle " + std::to_string(now.number) + ": paddr " +
                              hex(now.in.paddr) + " expected " + hex(expected.prdata & mask) +
                              " seen " + hex(seen.prdata & mask));
      } else {
        mismatch("prdata (paddr " + hex(now.in.paddr) + ")", expected.prdata & mask,
                 seen.prdata & mask, true);
      }
    }
  }
  if (read_done) check_walk_results(now);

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

// A read completing in the last cycle of the history took its data in the
// cycle before
const Cycle* Env::read_taken() const {
  return history_.size() < 2 ? nullptr : &past(1);
}

// Statistics the specification does not fix for this read, and SNAP_VALID
// and SNAP_CRC while the walk may still run, checked by check_walk_results()
// instead
ApbRelax Env::relax(const Cycle& now) {
  ApbRelax loose;
  const uint32_t word = now.in.paddr & 0xFFCu;
  const bool stat_read = now.in.psel && now.in.penable && !now.in.pwrite && now.seen.pready &&
                         (word == TIC_REG_WINDOW_COUNT || stat_register(word));
  if (stat_read && model.read_checked()) {
    ++checked_stat_reads_;
  } else if (stat_read) {
    // Undefined bits still read as zero
    ++unchecked_stat_reads_;
    loose.prdata_mask = ~tic::stat_defined_bits(word);
    return loose;
  }
  const Cycle* taken = read_taken();
  if (taken == nullptr) return loose;

  // SHADOW, HEALTH_* and GEAR while a loop update runs
  const tic::Model::ReadBound bound = model.read_bound(word, taken->number);
  loose.prdata_mask = bound.mask;
  const bool read_done = now.in.psel && now.in.penable && !now.in.pwrite && now.seen.pready;
  if (read_done && bound.mask != 0xFFFFFFFFu) ++loop_bounded_reads_;

  if (!taken->snapshot_in_flight) return loose;
  const uint32_t addr = now.in.paddr & 0xFFCu;
  if (addr == TIC_REG_STATUS && taken->snapshot_age != 0) {
    loose.prdata_mask = ~TIC_STATUS_SNAP_VALID;
  } else if (addr == TIC_REG_SNAP_CRC) {
    loose.prdata = true;
  }
  return loose;
}

void Env::follow_walk(Cycle& now) {
  const int age = model.snapshot_age();
  if (age == 1) {
    tic::CoefSet active;
    for (const tic::CoefKind kind : {tic::kOffset, tic::kGain, tic::kSkew}) {
      for (int lane = 0; lane < tic::kLanes; ++lane) {
        set_coef(active, kind, lane, model.active(kind, lane));
      }
    }
    walk_ = Walk{};
    walk_.command = now.number - 1;
    walk_.first = kWalkEarliest;
    walk_.last = kWalkLatest;
    walk_.crc = tic::bank_crc(active);
  }
  if (!model.port_access()) return;

  // The model takes the port state the design shows, once it fits one walk.
  // A read shows the state of the cycle in which it took its data.
  const bool busy = !now.seen.pready;
  const int port_age = model.port_age();
  if (port_age != 0 && comparing_) {
    const std::string what = std::string("a transfer on the bank's read port ") +
                             (busy ? "held" : "let through") + " in cycle a+" +
                             std::to_string(port_age);
    if (busy) {
      narrow_walk(now, port_age - (kWalkCycles - 1), port_age, what);
    } else if (port_age < kWalkLatest) {
      narrow_walk(now, port_age + 1, kWalkLatest, what);
    } else {
      narrow_walk(now, kWalkEarliest, port_age - kWalkCycles, what);
    }
  }
  model.follow_port(busy);
  now.expected = model.eval(now.in);
}

// A STAT_P or STAT_R read completes when the design's lane RAM port is free
void Env::follow_stat_port(Cycle& now) {
  if (model.stat_port_bounded()) {
    model.follow_stat_port(!now.seen.pready);
    now.expected = model.eval(now.in);
    return;
  }

  // Past its two wait states the read may only be held for the port
  const int64_t waited = model.stat_pair_waited();
  if (!comparing_ || waited < 2 || now.seen.pready) return;
  fail("cycle " + std::to_string(now.number) + ": STAT_P or STAT_R read of " + hex(now.in.paddr) +
       " still held " + std::to_string(waited) + " cycles after its access phase began, " +
       (waited >= static_cast<int64_t>(tic::kPairReadLimit)
            ? "at the bound of " + std::to_string(tic::kPairReadLimit) + " cycles"
            : std::string("with no window or loop pass that could use the lane RAM port")));
}

// In an update with more than six walks in a slot the model commits when
// the design does, within the cycles the specification leaves open. The
// test checks the cycle at irq.
void Env::follow_loop_commit(Cycle& now) {
  if (!model.loop_commit_open()) return;
  svSetScope(commit_probe_);
  model.follow_loop_commit(tic_loop_commit_take() != 0);
  now.expected = model.eval(now.in);
}

void Env::narrow_walk(const Cycle& now, int earliest, int latest, const std::string& what) {
  walk_.first = std::max(walk_.first, earliest);
  walk_.last = std::min(walk_.last, latest);
  if (walk_.first <= walk_.last) return;
  fail("cycle " + std::to_string(now.number) + ": " + what + " of the SNAPSHOT in cycle a = " +
       std::to_string(walk_.command) +
       " fits no walk of 48 consecutive cycles from a+1..a+4 with the cycles before it");
}

void Env::check_walk_results(const Cycle& now) {
  const Cycle* taken = read_taken();
  if (taken == nullptr || !taken->snapshot_in_flight) return;
  const int age = taken->snapshot_age;
  const uint32_t addr = now.in.paddr & 0xFFCu;
  const uint32_t data = now.seen.prdata;

  // SNAP_VALID rises after the walk's last read and stays up
  if (addr == TIC_REG_STATUS && age != 0) {
    if (data & TIC_STATUS_SNAP_VALID) {
      narrow_walk(now, kWalkEarliest, age - kWalkCycles,
                  "SNAP_VALID set in cycle a+" + std::to_string(age));
      walk_.valid_seen = true;
    } else if (walk_.valid_seen) {
      fail("cycle " + std::to_string(now.number) + ": SNAP_VALID fell again in cycle a+" +
           std::to_string(age) + " of the SNAPSHOT in cycle " + std::to_string(walk_.command));
    }
  }

  // SNAP_CRC holds the last CRC until it loads the new one, at the latest with SNAP_VALID
  if (addr == TIC_REG_SNAP_CRC && data != walk_.crc &&
      (data != now.expected.prdata || (walk_.valid_seen && age != 0))) {
    fail("cycle " + std::to_string(now.number) + ": SNAP_CRC reads " + hex(data) +
         " during the SNAPSHOT in cycle " + std::to_string(walk_.command) + ", expected " +
         hex(walk_.crc) + (walk_.valid_seen ? "" : " or the last CRC " + hex(now.expected.prdata)));
  }
}

void Env::track_snapshot(const Cycle& now) {
  // Any clean CMD write with the SNAPSHOT bit counts, whatever its strobes
  const tic::PortIn& bus = now.in;
  if (bus.rst_n && bus.psel && bus.penable && bus.pwrite && now.seen.pready && !now.seen.pslverr &&
      (bus.paddr & 0xFFCu) == TIC_REG_CMD && (bus.pwdata & TIC_CMD_SNAPSHOT) != 0) {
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
