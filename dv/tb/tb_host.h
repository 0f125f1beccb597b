// Register-level host operations
#pragma once

#include <cstdint>
#include <string>

#include "tb_apb.h"
#include "tb_env.h"
#include "tb_ref.h"
#include "tic_regs.h"

namespace tb {

class Host {
 public:
  Host(Env& env, Apb& apb);

  // Transfers that must succeed
  uint32_t read(uint32_t addr);
  ApbResult write(uint32_t addr, uint32_t data, uint32_t strb = 0xFu);
  ApbResult command(uint32_t bits);

  // Transfers that must fail with PSLVERR
  ApbResult refused_write(uint32_t addr, uint32_t data, uint32_t strb = 0xFu);
  ApbResult refused_read(uint32_t addr);

  void expect_read(uint32_t addr, uint32_t value, const std::string& what);
  uint32_t status() { return read(TIC_REG_STATUS); }

  // Writes MODE_REQ and waits until the mode in force follows
  ApbResult set_mode(unsigned mode);

  // Coefficient bank
  void load_shadow(const tic::CoefSet& set);
  tic::CoefSet read_bank(bool active);
  void expect_bank(bool active, const tic::CoefSet& set, const std::string& what);
  uint32_t coef_data(tic::CoefKind kind, int32_t value);
  tic::CoefSet random_set();

 private:
  Env& env_;
  Apb& apb_;
};

}  // namespace tb
