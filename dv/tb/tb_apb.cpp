#include "tb_apb.h"

namespace tb {

Apb::Apb(Env& env) : env_(env) { idle(); }

void Apb::idle() {
  // The bus carries junk while PSEL is low
  tic::PortIn& in = env_.in;
  in.psel = false;
  in.penable = false;
  in.pwrite = env_.chance(0.5);
  in.paddr = static_cast<uint32_t>(env_.uniform(0, 0xFFF));
  in.pwdata = static_cast<uint32_t>(env_.uniform(0, 0xFFFFFFFFu));
  in.pstrb = static_cast<uint32_t>(env_.uniform(0, 0xF));
  in.pprot = static_cast<uint32_t>(env_.uniform(0, 7));
}

void Apb::present(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool access) {
  tic::PortIn& in = env_.in;
  in.psel = true;
  in.penable = access;
  in.pwrite = write;
  in.paddr = addr & 0xFFFu;
  in.pwdata = data;
  in.pstrb = write ? (strb & 0xFu) : 0u;
}

ApbResult Apb::transfer(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  ApbResult result;
  if (!write) data = static_cast<uint32_t>(env_.uniform(0, 0xFFFFFFFFu));

  if (start_at != 0) {
    if (start_at < env_.cycle()) fail("testbench asked for an APB setup phase in the past");
    while (env_.cycle() < start_at) {
      idle();
      env_.step();
    }
    start_at = 0;
  } else {
    const int gap = static_cast<int>(env_.uniform(gap_min, gap_max));
    for (int i = 0; i < gap; ++i) {
      idle();
      env_.step();
    }
  }

  env_.in.pprot = static_cast<uint32_t>(env_.uniform(0, 7));
  for (;;) {
    // An abandoned transfer may stay on the bus during reset, and starts again after it
    while (env_.reset_at(env_.cycle())) {
      result.waited_reset = true;
      if (env_.chance(0.5)) {
        present(write, addr, data, strb, true);
      } else {
        idle();
      }
      env_.step();
    }

    present(write, addr, data, strb, false);
    result.setup = env_.cycle();
    env_.step();
    if (!env_.last().in.rst_n) {
      ++result.restarts;
      continue;
    }

    present(write, addr, data, strb, true);
    result.waits = 0;
    bool abandoned = false;
    for (;;) {
      env_.step();
      const Cycle& now = env_.last();
      if (!now.in.rst_n) {
        abandoned = true;
        break;
      }
      if (now.seen.pready) break;
      if (!write && read_data_moves) {
        env_.in.pwdata = static_cast<uint32_t>(env_.uniform(0, 0xFFFFFFFFu));
      }
      if (++result.waits > wait_limit) {
        fail("cycle " + std::to_string(now.number) + ": APB " + (write ? "write" : "read") +
             " of " + hex(addr) + " not completed after " + std::to_string(wait_limit) +
             " wait states");
      }
    }
    if (abandoned) {
      ++result.restarts;
      continue;
    }

    const Cycle& now = env_.last();
    result.done = now.number;
    result.error = now.seen.pslverr;
    result.data = now.seen.prdata;
    break;
  }

  idle();
  return result;
}

ApbResult Apb::write(uint32_t addr, uint32_t data, uint32_t strb) {
  return transfer(true, addr, data, strb);
}

ApbResult Apb::read(uint32_t addr) { return transfer(false, addr, 0, 0); }

}  // namespace tb
