// APB4 requester
#pragma once

#include <cstdint>

#include "tb_env.h"

namespace tb {

struct ApbResult {
  bool error = false;
  uint32_t data = 0;
  int waits = 0;
  uint64_t setup = 0;
  uint64_t done = 0;
  int restarts = 0;
  bool waited_reset = false;
};

class Apb {
 public:
  explicit Apb(Env& env);

  ApbResult write(uint32_t addr, uint32_t data, uint32_t strb = 0xFu);
  ApbResult read(uint32_t addr);
  ApbResult transfer(bool write, uint32_t addr, uint32_t data, uint32_t strb);

  // Idle cycles before each setup phase, drawn from gap_min..gap_max
  int gap_min = 0;
  int gap_max = 3;

  // When set, the next setup phase falls exactly in this cycle
  uint64_t start_at = 0;

  // Watchdog on wait states
  int wait_limit = 200;

  // PWDATA of a read takes a new value in every wait state. The AMBA APB
  // specification holds PWDATA stable through a write only.
  bool read_data_moves = false;

  void idle();

 private:
  void present(bool write, uint32_t addr, uint32_t data, uint32_t strb, bool access);

  Env& env_;
};

}  // namespace tb
