// Register file, stepped per APB transfer

#include "tic_regfile.h"

#include <bitset>

#include "../../sw/tic_regs.h"
#include "tic_arith.h"
#include "tic_stats_model.h"

namespace tic {

namespace {

constexpr uint32_t kAddressMask = 0xFFCu;
constexpr uint32_t kCoefWindow = 0x40u * kCoefKinds;
constexpr uint32_t kModeMask = 0x3u;
constexpr uint32_t kLogWindowsMin = 12;
constexpr uint32_t kLogWindowsMax = 16;

uint32_t strobe_mask(uint32_t pstrb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if (pstrb & (1u << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

uint32_t merge(uint32_t current, uint32_t wdata, uint32_t byte_mask) {
  return (current & ~byte_mask) | (wdata & byte_mask);
}

bool in_window(uint32_t offset, uint32_t base) {
  return offset >= base && offset < base + kCoefWindow;
}

CoefKind window_kind(uint32_t offset, uint32_t base) {
  return static_cast<CoefKind>((offset - base) / 0x40u);
}

int window_lane(uint32_t offset) {
  return static_cast<int>((offset & 0x3Fu) / 4u);
}

bool in_stat_window(uint32_t offset) {
  return offset >= TIC_REG_STAT_FIRST && offset <= TIC_REG_STAT_LAST;
}

}  // namespace

const std::array<RegisterFile::ConfigField, RegisterFile::kConfigRegs>
    RegisterFile::kConfig = {{
        {TIC_REG_UPDATE_CFG,
         TIC_UPDATE_CFG_LOG_WINDOWS_MASK | TIC_UPDATE_CFG_LOOP_ENABLE_MASK,
         TIC_RESET_UPDATE_CFG},
        {TIC_REG_OFFSET_STEP, 0x1FFF1F1Fu, TIC_RESET_OFFSET_STEP},
        {TIC_REG_GAIN_STEP, 0x1FFF1F1Fu, TIC_RESET_GAIN_STEP},
        {TIC_REG_SKEW_STEP, 0x1FFF1F1Fu, TIC_RESET_SKEW_STEP},
        {TIC_REG_OFFSET_STEP_MAX, 0x0000FFFFu, TIC_RESET_STEP_MAX},
        {TIC_REG_GAIN_STEP_MAX, 0x0000FFFFu, TIC_RESET_STEP_MAX},
        {TIC_REG_SKEW_STEP_MAX, 0x0000FFFFu, TIC_RESET_STEP_MAX},
        {TIC_REG_QUAL_LEVEL, 0x00000FFFu, TIC_RESET_QUAL_LEVEL},
        {TIC_REG_POWER_FLOOR, 0x00FFFFFFu, TIC_RESET_POWER_FLOOR},
        {TIC_REG_CLIP_CFG, 0x0000001Fu, TIC_RESET_CLIP_CFG},
        {TIC_REG_FREEZE_CFG, 0x1F1F1F1Fu, TIC_RESET_FREEZE_CFG},
        {TIC_REG_HOLDOFF, 0xFFFFFFFFu, TIC_RESET_HOLDOFF},
        {TIC_REG_STARVE_LIMIT, 0x00FFFFFFu, TIC_RESET_STARVE_LIMIT},
        {TIC_REG_CONV_CFG, 0x00FFFFFFu, TIC_RESET_CONV_CFG},
        {TIC_REG_DIV_CFG, 0x00FFFFFFu, TIC_RESET_DIV_CFG},
    }};

void RegisterFile::reset() {
  for (int i = 0; i < kConfigRegs; ++i) config_[i] = kConfig[i].reset;
  irq_status_ = 0;
  irq_enable_ = 0;
  irq_ = false;
  read_pending_ = false;
  read_taken_ = false;
  read_bounded_ = false;
  read_value_ = 0;
  read_error_ = false;
}

uint32_t RegisterFile::config(uint32_t offset) const {
  const int index = config_index(offset);
  return index >= 0 ? config_[index] : 0;
}

int RegisterFile::config_index(uint32_t offset) {
  for (int i = 0; i < kConfigRegs; ++i) {
    if (kConfig[i].offset == offset) return i;
  }
  return -1;
}

uint32_t RegisterFile::read(uint32_t offset, const Sequencer& sequencer,
                            const CoefBank& bank,
                            const CalibrationStatus& calibration,
                            bool& mapped) const {
  mapped = true;

  // Statistics window, zero while no statistics are attached
  if (in_stat_window(offset)) {
    return calibration.statistics ? calibration.statistics->read(offset) : 0;
  }

  // Coefficient windows, sign-extended
  if (in_window(offset, TIC_REG_SHADOW_OFFSET(0))) {
    return static_cast<uint32_t>(bank.shadow(
        window_kind(offset, TIC_REG_SHADOW_OFFSET(0)), window_lane(offset)));
  }
  if (in_window(offset, TIC_REG_ACTIVE_OFFSET(0))) {
    return static_cast<uint32_t>(bank.active(
        window_kind(offset, TIC_REG_ACTIVE_OFFSET(0)), window_lane(offset)));
  }

  const int index = config_index(offset);
  if (index >= 0) return config_[index];

  switch (offset) {
    case TIC_REG_ID:
      return TIC_ID_VALUE;
    case TIC_REG_MODE_REQ:
      return sequencer.mode_request();
    case TIC_REG_STATUS: {
      uint32_t status = static_cast<uint32_t>(sequencer.mode());
      if (sequencer.commit_busy()) status |= TIC_STATUS_COMMIT_BUSY;
      if (calibration.update_busy) status |= TIC_STATUS_UPDATE_BUSY;
      if (sequencer.snap_lock()) status |= TIC_STATUS_SNAP_LOCK;
      if (sequencer.snap_valid()) status |= TIC_STATUS_SNAP_VALID;
      if (sequencer.restore_busy()) status |= TIC_STATUS_RESTORE_BUSY;
      if (sequencer.mode_pending()) status |= TIC_STATUS_MODE_PENDING;
      return status;
    }
    case TIC_REG_CMD:
      return 0;
    case TIC_REG_IRQ_STATUS:
      return irq_status_;
    case TIC_REG_IRQ_ENABLE:
      return irq_enable_;
    case TIC_REG_SNAP_CRC:
      return sequencer.snap_crc();
    case TIC_REG_RESTORE_CRC:
      return sequencer.restore_crc();
    case TIC_REG_HEALTH_OFFSET:
      return calibration.health[TIC_LOOP_OFFSET];
    case TIC_REG_HEALTH_GAIN:
      return calibration.health[TIC_LOOP_GAIN];
    case TIC_REG_HEALTH_SKEW:
      return calibration.health[TIC_LOOP_SKEW];
    case TIC_REG_UPDATE_COUNT:
      return calibration.update_count;
    case TIC_REG_WINDOW_COUNT:
      return calibration.window_count;
    case TIC_REG_GEAR:
      return calibration.gear;
    default:
      break;
  }
  mapped = false;
  return 0;
}

// Fills in the effect of a write, or only flags the error
void RegisterFile::write(uint32_t offset, uint32_t wdata, uint32_t byte_mask,
                         const Sequencer& sequencer, const CoefBank& bank,
                         Access& access) const {
  const bool foreground = sequencer.mode() == kModeForeground;

  // Shadow coefficients, merged into the sign-extended value
  if (in_window(offset, TIC_REG_SHADOW_OFFSET(0))) {
    if (!foreground) {
      access.error = true;
      return;
    }
    const CoefKind kind = window_kind(offset, TIC_REG_SHADOW_OFFSET(0));
    const int lane = window_lane(offset);
    const uint32_t current = static_cast<uint32_t>(bank.shadow(kind, lane));
    access.request.shadow_write = true;
    access.request.kind = kind;
    access.request.lane = lane;
    access.request.value =
        sign_extend(merge(current, wdata, byte_mask), coef_bits(kind));
    return;
  }

  const int index = config_index(offset);
  if (index >= 0) {
    const uint32_t value =
        merge(config_[index], wdata, byte_mask) & kConfig[index].mask;
    if (offset == TIC_REG_UPDATE_CFG) {
      const uint32_t log_windows = value & TIC_UPDATE_CFG_LOG_WINDOWS_MASK;
      if (log_windows < kLogWindowsMin || log_windows > kLogWindowsMax) {
        access.error = true;
        return;
      }
    }
    access.config_index = index;
    access.config_value = value;
    return;
  }

  switch (offset) {
    case TIC_REG_MODE_REQ:
      access.request.mode_write = true;
      access.request.mode_request =
          merge(sequencer.mode_request(), wdata, byte_mask) & kModeMask;
      return;

    case TIC_REG_CMD: {
      // CMD reads as zero, so unstrobed bytes write zero
      const uint32_t command = wdata & byte_mask & kCmdMask;
      const bool commit_or_restore = command & (kCmdCommit | kCmdRestore);
      const bool snapshot = command & kCmdSnapshot;
      if (std::bitset<32>(command).count() > 1 ||
          (commit_or_restore && (!foreground || sequencer.snap_lock())) ||
          (snapshot && sequencer.snap_lock())) {
        access.error = true;
        return;
      }
      access.request.command = command;
      return;
    }

    case TIC_REG_IRQ_STATUS:
      access.irq_clear = wdata & byte_mask & TIC_IRQ_MASK;
      return;

    case TIC_REG_IRQ_ENABLE:
      access.irq_enable_write = true;
      access.irq_enable = merge(irq_enable_, wdata, byte_mask) & TIC_IRQ_MASK;
      return;

    case TIC_REG_RESTORE_CRC:
      access.request.restore_crc_write = true;
      access.request.restore_crc =
          merge(sequencer.restore_crc(), wdata, byte_mask);
      return;

    default:
      // Mapped but read-only, or unmapped
      access.error = true;
      return;
  }
}

RegisterFile::Access RegisterFile::decode(
    const PortIn& in, const Sequencer& sequencer, const CoefBank& bank,
    const CalibrationStatus& calibration, const Port& port,
    bool read_held) const {
  Access access;
  if (!in.rst_n || !in.psel || !in.penable) return access;

  const uint32_t offset = in.paddr & kAddressMask;
  const bool shadow = in_window(offset, TIC_REG_SHADOW_OFFSET(0));
  const bool active = in_window(offset, TIC_REG_ACTIVE_OFFSET(0));

  if (in.pwrite) {
    // Wait states
    const bool bank_write = shadow || offset == TIC_REG_CMD ||
                            offset == TIC_REG_MODE_REQ;
    if (bank_write && sequencer.writes_held()) return access;

    // A SHADOW write with one of the field's two bytes strobed merges the
    // current value, which it reads through the bank's only read port
    access.port_wait = shadow && ((in.pstrb ^ (in.pstrb >> 1)) & 1u);
    bool port_busy = port.busy;
    if (access.port_wait && port.bounded) {
      access.port_question = true;
      if (port.choice >= 0) port_busy = port.choice != 0;
    }
    if (access.port_wait && port_busy) return access;

    access.ready = true;
    access.write = true;
    write(offset, in.pwdata, strobe_mask(in.pstrb), sequencer, bank, access);
    return access;
  }

  // A read completes in the cycle after the one that took its data. If that
  // cycle's port state was bounded, the design's choice decides.
  if (read_pending_ && !read_held) {
    bool taken = read_taken_;
    if (read_bounded_) {
      access.port_question = true;
      if (port.choice >= 0) taken = port.choice == 0;
    }
    if (taken) {
      access.ready = true;
      access.error = read_error_;
      access.rdata = read_value_;
      return access;
    }
  }

  // Otherwise it takes its data in this cycle unless a coefficient read
  // finds the port busy
  access.port_wait = shadow || active;
  access.read_pending = true;
  access.read_taken = !(access.port_wait && port.busy);
  access.read_bounded = access.port_wait && port.bounded;
  bool mapped = false;
  const uint32_t value = read(offset, sequencer, bank, calibration, mapped);
  access.read_error = !mapped;
  access.read_value = mapped ? value : 0;
  return access;
}

void RegisterFile::clock(const Access& access, const Sequencer::Events& events,
                         const CalibrationStatus& calibration) {
  irq_ = (irq_status_ & irq_enable_) != 0;

  read_pending_ = access.read_pending;
  read_taken_ = access.read_taken;
  read_bounded_ = access.read_bounded;
  read_value_ = access.read_value;
  read_error_ = access.read_error;

  uint32_t clear = 0;
  if (access.ready && !access.error) {
    if (access.config_index >= 0) {
      config_[access.config_index] = access.config_value;
    }
    if (access.irq_enable_write) irq_enable_ = access.irq_enable;
    clear = access.irq_clear;
  }

  // Events win over a W1C write in the same cycle
  uint32_t set = calibration.irq_events;
  if (events.restore_error) set |= TIC_IRQ_RESTORE_ERROR;
  irq_status_ = ((irq_status_ & ~clear) | set) & TIC_IRQ_MASK;
}

}  // namespace tic
