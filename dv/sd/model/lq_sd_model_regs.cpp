// ============================================================================
// lq_sd_model_regs.cpp : APB register file of the lq_sd model
// ============================================================================
#include "lq_sd_model.h"

namespace sd {

namespace {

constexpr uint32_t kAddressMask = 0xFFF;

bool in_set(uint32_t address, uint32_t base) { return address >= base && address < base + 4 * kRefs; }

uint32_t signed_field(int value) { return static_cast<uint32_t>(static_cast<int32_t>(value)); }

}  // namespace

// ----------------------------------------------------------------------------
// Reads and errors
// ----------------------------------------------------------------------------
SdModel::Access SdModel::decide_access(const SdPins& pins) const {
  Access access;
  const uint32_t address = pins.paddr & kAddressMask;
  const bool write = pins.pwrite;
  const uint32_t data = pins.pwdata;
  const bool reset = dp_reset();

  if (address & 3) {
    access.error = true;
    return access;
  }

  bool read_only = false;
  uint32_t value = 0;
  switch (address) {
    case kRegId:
      read_only = true;
      value = kIdValue;
      break;
    case kRegVersion:
      read_only = true;
      value = kVersionValue;
      break;
    case kRegConfig:
      read_only = true;
      value = static_cast<uint32_t>(block_) | static_cast<uint32_t>(adapt_lanes_) << 8 |
              static_cast<uint32_t>(lanes_) << 16;
      break;
    case kRegCtrl:
      value = (dp_ctrl_ ? kCtrlDpReset : 0) | (precode_ ? kCtrlPrecode : 0);
      break;
    case kRegCmd:
      if (write && ((data & ~kCmdMask) != 0 || ((data & kCmdCommit) && (busy() || pending())) ||
                    ((data & kCmdMask) != 0 && reset)))
        access.error = true;
      break;
    case kRegStatus:
      read_only = true;
      if (reset)
        value = kStatusDpReset;
      else
        value = (busy() ? kStatusBusy : 0) | (pending() ? kStatusPending : 0) |
                static_cast<uint32_t>(tag_) << kStatusTagLsb;
      break;
    case kRegAdapt:
      value = adapt_;
      if (write && (((data >> kStepAcqLsb) & 0xF) > kStepMax || ((data >> kStepTrkLsb) & 0xF) > kStepMax))
        access.error = true;
      break;
    case kRegCommitIntvl:
      value = commit_intvl_;
      break;
    case kRegRefUnit:
      value = ref_unit_;
      if (write && (data & 0x1F) > kUnitMax) access.error = true;
      break;
    case kRegCommitCount:
      read_only = true;
      value = commit_count_;
      break;
    case kRegUpdateCount:
      read_only = true;
      value = update_count_;
      break;
    case kRegErrWindow:
      value = err_window_;
      if (write && (data & 0x1F) > kWindowMax) access.error = true;
      break;
    case kRegErrPowerLo:
      read_only = true;
      value = static_cast<uint32_t>(errpow_snapshot_);
      break;
    case kRegErrPowerHi:
      read_only = true;
      value = err_power_hi_copy_;
      break;
    case kRegErrWindows:
      read_only = true;
      value = err_windows_;
      break;
    case kRegPrbsCtrl:
      value = prbs_en_ ? 1 : 0;
      break;
    case kRegPrbsStatus:
      read_only = true;
      value = (prbs_lock_ && prbs_en_) ? 1 : 0;
      break;
    case kRegPrbsErrLo:
      read_only = true;
      value = static_cast<uint32_t>(prbs_errors_);
      break;
    case kRegPrbsErrHi:
      read_only = true;
      value = prbs_err_hi_copy_;
      break;
    default:
      if (in_set(address, kRegShadowRef0)) {
        value = signed_field(acc_[(address - kRegShadowRef0) / 4] >> kAccFrac);
        if (write && (busy() || pending() || reset)) access.error = true;
      } else if (in_set(address, kRegActiveRef0)) {
        read_only = true;
        value = signed_field(active_.ref[(address - kRegActiveRef0) / 4]);
      } else {
        access.error = true;
      }
      break;
  }

  if (write && read_only) access.error = true;
  access.read = (write || access.error) ? 0 : value;
  return access;
}

uint32_t SdModel::peek(uint32_t address) const {
  SdPins pins;
  pins.paddr = address;
  return decide_access(pins).read;
}

// ----------------------------------------------------------------------------
// Writes and read side effects
// ----------------------------------------------------------------------------
void SdModel::apply_access(const SdPins& pins, bool& soft_commit, bool& prbs_clear) {
  if (decide_access(pins).error) return;
  const uint32_t address = pins.paddr & kAddressMask;
  const uint32_t data = pins.pwdata;

  if (!pins.pwrite) {
    if (address == kRegErrPowerLo) err_power_hi_copy_ = static_cast<uint32_t>(errpow_snapshot_ >> 32) & 0xFFFF;
    if (address == kRegPrbsErrLo) prbs_err_hi_copy_ = static_cast<uint32_t>(prbs_errors_ >> 32);
    return;
  }

  switch (address) {
    case kRegCtrl:
      dp_ctrl_ = (data & kCtrlDpReset) != 0;
      precode_ = (data & kCtrlPrecode) != 0;
      break;
    case kRegCmd:
      soft_commit = (data & kCmdCommit) != 0;
      prbs_clear = (data & kCmdPrbsClear) != 0;
      break;
    case kRegAdapt:
      adapt_ = data & kAdaptMask;
      break;
    case kRegCommitIntvl:
      commit_intvl_ = data & 0xFFFF;
      break;
    case kRegRefUnit:
      ref_unit_ = data & 0x1F;
      break;
    case kRegErrWindow:
      err_window_ = data & 0x1F;
      break;
    case kRegPrbsCtrl:
      prbs_en_ = (data & 1) != 0;
      break;
    default:
      if (in_set(address, kRegShadowRef0))
        acc_[(address - kRegShadowRef0) / 4] = static_cast<int32_t>(static_cast<int8_t>(data & 0xFF)) * (1 << kAccFrac);
      break;
  }
}

}  // namespace sd
