// ============================================================================
// lq_tic_model.cpp : lq_tic resets, sequencer, windows and updates
// ============================================================================
#include <algorithm>
#include <stdexcept>

#include "lq_tic_model.h"

namespace tic {

TicModel::TicModel(int lanes, int subadcs) {
  size_.lanes = lanes;
  size_.subadcs = subadcs;
  if (subadcs < 2 || subadcs > 16 || (subadcs & (subadcs - 1)) || lanes % subadcs ||
      lanes / subadcs > 256)
    throw std::invalid_argument("TicModel: illegal size");
  reset_registers();
  reset_engine();
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void TicModel::reset_registers() {
  sync_ = {false, false};
  soft_ = {false, false, false};
  ctrl_ = kCtrlReset;
  int_status_ = 0;
  int_enable_ = 0;
  window_ = kWindowReset;
  decimate_ = kDecimateReset;
  settle_ = kSettleReset;
  phase_windows_ = kPhaseWindowsReset;
  step_acq_ = kStepAcqReset;
  step_trk_ = kStepTrkReset;
  max_step_ = kMaxStepReset;
  los_level_ = kLosLevelReset;
  lock_windows_ = kLockWindowsReset;
  loops_.clear(size_.subadcs);
}

void TicModel::reset_engine() {
  accepted_last_ = false;
  previous_sample_ = 0;
  state_ = kIdle;
  settle_count_ = 0;
  timer_ = 0;
  decimate_count_ = 0;
  window_words_ = 0;
  latched_ = Window{};
  window_fresh_ = false;
  sums_.clear(size_.subadcs);
  snapshot_.clear(size_.subadcs);
  estimate_sums_.clear(size_.subadcs);
  pending_.clear();
  snapshots_ = 0;
  updates_ = 0;
  phase_ = kPhaseIdle;
  phase_count_ = 0;
  lock_count_ = 0;
  low_signal_ = false;
  commit_ = Commit{};
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
namespace {

bool in_array(uint32_t address, uint32_t base, int subadcs, int& index) {
  if (address < base || address >= base + 0x40) return false;
  index = static_cast<int>((address - base) / 4);
  return index < subadcs;
}

uint32_t sign_extend(int64_t value) { return static_cast<uint32_t>(static_cast<int32_t>(value)); }

}  // namespace

uint32_t TicModel::peek(uint32_t address, bool* error) const {
  const bool soft = soft_reset();
  const bool engine = engine_reset();
  bool bad = false;
  uint32_t value = 0;
  int k = 0;
  if (address & 3) {
    bad = true;
  } else if (in_array(address, kRegCodeOffset0, size_.subadcs, k)) {
    value = sign_extend(loops_.code[kOffset][k]);
  } else if (in_array(address, kRegCodeGain0, size_.subadcs, k)) {
    value = sign_extend(loops_.code[kGain][k]);
  } else if (in_array(address, kRegCodeSkew0, size_.subadcs, k)) {
    value = sign_extend(loops_.code[kSkew][k]);
  } else if (in_array(address, kRegStatS10, size_.subadcs, k)) {
    value = engine ? 0 : sign_extend(snapshot_.s1[k]);
  } else if (in_array(address, kRegStatS20, size_.subadcs, k)) {
    value = engine ? 0 : static_cast<uint32_t>(snapshot_.s2[k]);
  } else if (in_array(address, kRegStatS30, size_.subadcs, k)) {
    value = engine ? 0 : static_cast<uint32_t>(snapshot_.s3[k]);
  } else if (in_array(address, kRegStatFs0, size_.subadcs, k)) {
    value = engine ? 0 : static_cast<uint32_t>(snapshot_.fs[k]);
  } else {
    switch (address) {
      case kRegId: value = kIdValue; break;
      case kRegVersion: value = kVersionValue; break;
      case kRegConfig:
        value = static_cast<uint32_t>(size_.subadcs) | (static_cast<uint32_t>(size_.lanes) << 16);
        break;
      case kRegCtrl: value = ctrl_ & kCtrlMask; break;
      case kRegStatus:
        value = soft ? kStatusSoftReset : 0;
        if (!engine) {
          if (lock_count() >= static_cast<int>(lock_windows_)) value |= kStatusLock;
          if (low_signal_) value |= kStatusLowSignal;
          value |= static_cast<uint32_t>(state_) << kStatusStateLsb;
          value |= static_cast<uint32_t>(phase()) << kStatusPhaseLsb;
        }
        break;
      case kRegIntStatus: value = int_status_; break;
      case kRegIntEnable: value = int_enable_; break;
      case kRegWindow: value = window_; break;
      case kRegDecimate: value = decimate_; break;
      case kRegSettle: value = settle_; break;
      case kRegPhaseWindows: value = phase_windows_; break;
      case kRegStepAcq: value = step_acq_; break;
      case kRegStepTrk: value = step_trk_; break;
      case kRegMaxStep: value = max_step_; break;
      case kRegLosLevel: value = los_level_; break;
      case kRegLockWindows: value = lock_windows_; break;
      case kRegSnapshots: value = engine ? 0 : snapshots_; break;
      case kRegUpdates: value = engine ? 0 : updates_; break;
      default: bad = true; break;
    }
  }
  if (error) *error = bad;
  return bad ? 0 : value;
}

bool TicModel::write_refused(uint32_t address, uint32_t data) const {
  bool bad = false;
  peek(address, &bad);
  if (bad) return true;
  const bool running = run();
  int k = 0;
  if (in_array(address, kRegCodeOffset0, size_.subadcs, k) ||
      in_array(address, kRegCodeGain0, size_.subadcs, k) ||
      in_array(address, kRegCodeSkew0, size_.subadcs, k))
    return running || (data & 0x7F) == 0x40;
  if (address >= kRegStatS10) return true;
  switch (address) {
    case kRegCtrl: return running && ((data ^ ctrl_) & kCtrlModeMask) != 0;
    case kRegIntStatus:
    case kRegIntEnable: return false;
    case kRegWindow: return (data & 0x1F) < kWindowMin || (data & 0x1F) > kWindowMax;
    case kRegDecimate: return (data & 0x3FF) == 0;
    case kRegSettle:
    case kRegPhaseWindows:
    case kRegLosLevel: return running;
    case kRegStepAcq:
    case kRegStepTrk: return running || ((data >> 8) & 0xF) > kStepSkewMax;
    case kRegMaxStep: return running || (data & 0x3F) == 0;
    case kRegLockWindows: return running || (data & 0xFF) == 0;
    default: return true;
  }
}

// Write of the access cycle, at the edge that ends it
void TicModel::apply_write(const Pins& pins) {
  const uint32_t address = pins.paddr;
  const uint32_t data = pins.pwdata;
  if (write_refused(address, data)) return;
  int k = 0;
  for (int trim = 0; trim < kTrims; ++trim) {
    const uint32_t base = kRegCodeOffset0 + 0x40u * static_cast<uint32_t>(trim);
    if (in_array(address, base, size_.subadcs, k)) {
      const int code = static_cast<int>(static_cast<int8_t>(static_cast<uint8_t>(data << 1)) >> 1);
      loops_.code[trim][k] = code;
      loops_.acc[trim][k] = code * (1 << kFrac);
      return;
    }
  }
  switch (address) {
    case kRegCtrl: ctrl_ = data & kCtrlMask; break;
    case kRegIntStatus: int_status_ &= ~(data & kIntMask); break;
    case kRegIntEnable: int_enable_ = data & kIntMask; break;
    case kRegWindow: window_ = data & 0x1F; break;
    case kRegDecimate: decimate_ = data & 0x3FF; break;
    case kRegSettle: settle_ = data & 0xFF; break;
    case kRegPhaseWindows: phase_windows_ = data & 0xFFFFFF; break;
    case kRegStepAcq: step_acq_ = data & 0xFFF; break;
    case kRegStepTrk: step_trk_ = data & 0xFFF; break;
    case kRegMaxStep: max_step_ = data & 0x3F; break;
    case kRegLosLevel: los_level_ = data & 0x3FF; break;
    case kRegLockWindows: lock_windows_ = data & 0xFF; break;
    default: break;
  }
}

// ----------------------------------------------------------------------------
// Ports
// ----------------------------------------------------------------------------
void TicModel::eval(const Pins& pins, Ports& out) {
  if (!pins.rst_n) {
    reset_registers();
    reset_engine();
  }
  for (int trim = 0; trim < kTrims; ++trim) out.trim[trim] = loops_.code[trim];
  out.irq = (int_status_ & int_enable_) != 0;
  out.pready = !hard_reset();
  const bool access = pins.psel && pins.penable && out.pready;
  out.prdata = 0;
  out.pslverr = false;
  if (access) {
    if (pins.pwrite) {
      out.pslverr = write_refused(pins.paddr, pins.pwdata);
    } else {
      bool bad = false;
      out.prdata = peek(pins.paddr, &bad);
      out.pslverr = bad;
    }
  }
}

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
// Kind, loops, WINDOW and DECIMATE as held in the first cycle of COLLECT
void TicModel::start_window() {
  window_fresh_ = false;
  latched_.window_log = static_cast<int>(window_);
  latched_.decimate = static_cast<int>(decimate_);
  if (ctrl_ & kCtrlManual) {
    latched_.tracking = (ctrl_ & kCtrlManualTrack) != 0;
    latched_.enable = (ctrl_ >> 4) & 7;
  } else {
    latched_.tracking = phase_ == kPhaseTrack;
    latched_.enable = phase_ == kPhaseOffset ? 1 : phase_ == kPhaseGain ? 3 : phase_ >= kPhaseSkew ? 7 : 0;
  }
}

int TicModel::first_phase(int after) const {
  for (int phase = after + 1; phase <= kPhaseSkew; ++phase)
    if ((phase_windows_ >> (8 * (phase - kPhaseOffset))) & 0xFF) return phase;
  return kPhaseTrack;
}

void TicModel::clock(const Pins& pins) {
  const uint64_t now = cycle_++;
  if (!pins.rst_n) {
    reset_registers();
    reset_engine();
    return;
  }
  const bool hard = hard_reset();
  const bool engine = engine_reset();
  const uint32_t ctrl_now = ctrl_;
  const bool access = pins.psel && pins.penable && !hard;

  // Engine, then the write of the cycle
  uint32_t int_set = 0;
  if (!engine) {
    const bool accepted = pins.adc_valid;
    const bool run_now = (ctrl_now & kCtrlRun) != 0;
    const bool eligible = accepted && accepted_last_ && !pins.hold;
    const int latency = size_.update_latency();

    // Sampling
    bool last = false;
    if (state_ == kCollect) {
      if (window_fresh_) start_window();
      const bool sampled =
          eligible && run_now && (!latched_.tracking || decimate_count_ == latched_.decimate - 1);
      if (sampled) {
        add_word(size_, pins.adc_data.data(), previous_sample_, sums_);
        decimate_count_ = 0;
        ++window_words_;
        last = window_words_ == (1 << latched_.window_log);
      } else if (eligible) {
        ++decimate_count_;
      }
    }

    // Update of the window in ESTIMATE: accumulators, then codes a cycle later
    if (state_ == kEstimate && timer_ == latency - 1 && run_now && !pins.hold) {
      const Steps steps = steps_of(latched_.tracking ? step_trk_ : step_acq_);
      last_means_ = window_means(size_, estimate_sums_, latched_.window_log);
      last_errors_ = window_errors(last_means_);
      commit_ = Commit{};
      commit_.valid = true;
      commit_.low_signal = last_means_.mean2 < (int64_t(los_level_) << kLosShift);
      if (!commit_.low_signal) {
        Loops next = loops_;
        commit_.result = apply_update(size_, last_errors_, steps, latched_.enable,
                                      latched_.tracking, static_cast<int>(max_step_), next);
        loops_.acc = next.acc;
        commit_.codes = next;
        last_apply_cycle_ = now;
        last_enable_ = latched_.enable;
      }
    }
    if (state_ == kEstimate && timer_ == latency && commit_.valid) {
      if (commit_.low_signal) {
        low_signal_ = true;
        int_set |= kIntLowSignal;
      } else {
        low_signal_ = false;
        loops_.code = commit_.codes.code;
        ++updates_;
        int_set |= commit_.result.rails;
        if (run_now) {
          const bool locked = lock_count_ >= static_cast<int>(lock_windows_);
          lock_count_ = commit_.result.moved_more ? 0 : std::min(kLockMax, lock_count_ + 1);
          if (!locked && lock_count_ >= static_cast<int>(lock_windows_)) int_set |= kIntLock;
          if (phase_ >= kPhaseOffset && phase_ <= kPhaseSkew) {
            ++phase_count_;
            if (phase_count_ >= static_cast<int>((phase_windows_ >> (8 * (phase_ - 1))) & 0xFF)) {
              phase_ = first_phase(phase_);
              phase_count_ = 0;
              if (phase_ == kPhaseTrack) int_set |= kIntTrack;
            }
          }
        }
      }
      commit_ = Commit{};
    }

    // Snapshot five cycles after the last word
    if (!pending_.empty() && pending_.front().due == now) {
      snapshot_ = pending_.front().sums;
      ++snapshots_;
      pending_.pop_front();
    }

    // Window state
    const WindowState state_before = state_;
    const int count = settle_count_ + (accepted ? 1 : 0);
    if (!run_now) {
      state_ = kIdle;
    } else if (pins.hold) {
      state_ = kSettle;
      settle_count_ = 0;
    } else if (state_ == kIdle) {
      state_ = kSettle;
      settle_count_ = 0;
    } else if (state_ == kSettle) {
      if (count >= static_cast<int>(settle_)) {
        state_ = kCollect;
        window_fresh_ = true;
        window_start_ = now + 1;
        window_words_ = 0;
        decimate_count_ = 0;
        sums_.clear(size_.subadcs);
      } else {
        settle_count_ = std::min(kSettleMax, count);
      }
    } else if (state_ == kCollect) {
      if (last) {
        state_ = kEstimate;
        timer_ = 1;
        last_word_cycle_ = now;
        estimate_sums_ = sums_;
        pending_.push_back({now + kSnapDelay - 1, sums_});
      }
    } else if (timer_ == latency) {
      state_ = kSettle;
      settle_count_ = 0;
    } else {
      ++timer_;
    }

    // Phase and lock follow the window state
    if (state_ == kIdle) {
      phase_ = kPhaseIdle;
      phase_count_ = 0;
      lock_count_ = 0;
    } else if (state_before == kIdle) {
      phase_count_ = 0;
      if (ctrl_now & kCtrlManual) {
        phase_ = kPhaseManual;
      } else {
        phase_ = first_phase(kPhaseIdle);
        if (phase_ == kPhaseTrack) int_set |= kIntTrack;
      }
    }

    accepted_last_ = accepted;
    if (accepted) previous_sample_ = pins.adc_data[size_.lanes - 1];
  }

  // Register file
  if (access && pins.pwrite) apply_write(pins);
  int_status_ |= int_set;
  soft_[2] = soft_[1];
  soft_[1] = soft_[0];
  soft_[0] = (ctrl_ & kCtrlSoftReset) != 0;
  sync_[1] = sync_[0];
  sync_[0] = true;
  // A soft reset asserting in t + T_U drops the codes of an update whose
  // accumulators were already written
  if (engine_reset()) reset_engine();
}

}  // namespace tic
