// ============================================================================
// lq_model.cpp : transaction-level reference model of the equalizer
// ============================================================================
#include "lq_model.h"

#include <algorithm>
#include <cstdlib>

using namespace lq;

// ============================================================================
// Datapath
// ============================================================================
LqDatapath::LqDatapath(int lanes, bool dfe) : lanes_(lanes), dfe_(dfe) {
  extended_.assign(lanes_ + kHist, 0);
  cold_start(kMainPosReset, kThreshInitReset);
}

void LqDatapath::cold_start(int main_pos, const int thresh_init[kThr]) {
  main_pos_ = main_pos;
  active_ = LqCoefSet();
  active_.coef[main_pos] = kUnity;
  for (int j = 0; j < kThr; ++j) active_.thr[j] = thresh_init[j];
  std::fill(trim_, trim_ + kSubAdc, 0);
  std::fill(extended_.begin(), extended_.end(), 0);
  phase_ = 0;
  carry_ = 0;
}

// window[k] is extended sample n + k, so tap i reads window[14 - i]
int LqDatapath::ffe_z(const int* window, const LqCoefSet& set) {
  int sum = 0;
  for (int i = 0; i < kTaps; ++i)
    if (!set.gated[i]) sum += set.coef[i] * window[kTaps - 1 - i];
  return sat10((sum + 8) >> 4);
}

int LqDatapath::slice(int z, const int thr[kThr]) {
  int level = 0;
  for (int j = 0; j < kThr; ++j)
    if (z >= thr[j]) ++level;
  return level;
}

int LqDatapath::dfe_level(int z, int previous, const LqCoefSet& set) {
  int level = 0;
  for (int j = 0; j < kThr; ++j)
    if (z >= set.thr[j] + set.h1 * kAmplitude[previous]) ++level;
  return level;
}

void LqDatapath::process(const std::vector<int>& raw, LqWord& word) {
  word.trimmed.resize(lanes_);
  word.z.resize(lanes_);
  word.yhat.resize(lanes_);
  word.levels.resize(lanes_);

  // Trim and extend
  for (int n = 0; n < lanes_; ++n) {
    int x = sat7(raw[n] - trim_[sub_adc_of_lane(n)]);
    word.trimmed[n] = x;
    extended_[kHist + n] = x;
  }

  // FFE
  for (int n = 0; n < lanes_; ++n) word.z[n] = ffe_z(&extended_[n], active_);

  // Decisions
  word.carry_in = carry_;
  int previous = carry_;
  for (int n = 0; n < lanes_; ++n) {
    int z = word.z[n];
    if (dfe_) {
      word.yhat[n] = z - active_.h1 * kAmplitude[previous];
      previous = dfe_level(z, previous, active_);
    } else {
      word.yhat[n] = z;
      previous = slice(z, active_.thr);
    }
    word.levels[n] = static_cast<uint8_t>(previous);
  }
  carry_ = dfe_ ? previous : 0;
  word.main_pos = main_pos_;

  // History and interleave phase
  std::copy(extended_.end() - kHist, extended_.end(), extended_.begin());
  phase_ = (phase_ + lanes_) % kSubAdc;
}

// ============================================================================
// Cycle model
// ============================================================================
LqModel::LqModel(int lanes, bool dfe) : lanes_(lanes), dfe_(dfe), datapath_(lanes, dfe) {
  hard_reset_registers();
  cold_start();
}

void LqModel::hard_reset_registers() {
  regs_ = Registers();
  regs_.los_on = static_cast<uint32_t>(lanes_ * kLosOnPerLane);
  regs_.los_off = static_cast<uint32_t>(lanes_ * kLosOffPerLane);
  irq_status_ = 0;
  irq_unknown_ = 0;
  irq_events_.clear();
}

void LqModel::datapath_reset() {
  // Events of words still in the pipeline may or may not reach the status
  for (const IrqEvent& event : irq_events_) irq_unknown_ |= 1u << event.bit;
  irq_events_.clear();
  outputs_.clear();
  word_index_ = 0;
  los_state_ = true;
  los_pin_ = true;
  los_changes_.clear();
  los_words_ = 0;
  los_count_ = 0;
  sat_base_ = 0;
  sat_ambiguous_.clear();
  sat_cleared_ = false;
  sat_recent_.clear();
  cal_busy_ = false;
  cal_left_ = 0;
  cal_ended_ = false;
  trims_unknown_ = false;
  dp_unknown_ = false;
  pending_ = false;
  pending_applied_ = false;
  visible_update_ = false;
  commit_count_ = 0;
  visible_count_ = 0;
  for (int k = 0; k < kSubAdc; ++k) datapath_.set_trim(k, 0);
}

void LqModel::cold_start() {
  datapath_.cold_start(regs_.main_pos, regs_.thresh_init);
  shadow_ = datapath_.active();
  visible_active_ = shadow_;
  commit_count_ = 0;
  visible_count_ = 0;
  pending_ = false;
  pending_applied_ = false;
  visible_update_ = false;
}

void LqModel::resync_trims(const int trims[kSubAdc]) {
  for (int k = 0; k < kSubAdc; ++k) datapath_.set_trim(k, trims[k]);
  trims_unknown_ = false;
  dp_unknown_ = true;  // the history still holds samples of uncertain trims
}

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------
void LqModel::eval(const In& in, Out& out) {
  const uint64_t now = cycle_;

  // Resets
  if (!in.rst_n) sync1_ = sync2_ = false;
  const bool reg_reset = !sync2_;
  if (reg_reset) hard_reset_registers();
  const bool dp_arst_n = in.rst_n && !regs_.ctrl_dp_reset;
  if (!dp_arst_n) dp_sync1_ = dp_sync2_ = false;
  dp_active_ = !dp_sync2_;
  if (dp_active_)
    datapath_reset();
  else if (dp_was_active_)
    cold_start();
  dp_was_active_ = dp_active_;

  // Scheduled state
  update_irq(now);
  if (pending_ && pending_applied_ && now >= pending_apply_cycle_ + 2) pending_ = false;
  if (visible_update_ && now >= visible_update_cycle_) {
    visible_active_ = datapath_.active();
    visible_count_ = commit_count_;
    visible_update_ = false;
  }
  while (!los_changes_.empty() && los_changes_.front().first <= now) {
    los_pin_ = los_changes_.front().second;
    los_changes_.pop_front();
  }
  while (!sat_recent_.empty() && sat_recent_.front().first + 5 <= now) {
    sat_base_ += sat_recent_.front().second;
    sat_recent_.pop_front();
  }

  // Port outputs
  out = Out();
  out.pready = !reg_reset;
  out.los = los_pin_;
  out.los_known = !trims_unknown_;
  while (!outputs_.empty() && outputs_.front().cycle < now) outputs_.pop_front();
  if (!outputs_.empty() && outputs_.front().cycle == now) {
    out.dec_valid = true;
    out.dec_known = outputs_.front().known;
    out.levels = outputs_.front().levels;
  }
  uint32_t uncertain = irq_unknown_;
  for (const IrqEvent& event : irq_events_)
    if (now >= event.earliest) uncertain |= 1u << event.bit;
  out.irq = (irq_status_ & regs_.irq_enable) != 0;
  out.irq_known = out.irq || (uncertain & regs_.irq_enable) == 0;

  // APB access, then the ADC word of this cycle
  if (in.psel && in.penable && out.pready) apb_access(in, out);
  if (in.adc_valid && !dp_active_ && in.samples) accept_word(*in.samples);

  // Synchronizer flops
  if (in.rst_n) {
    sync2_ = sync1_;
    sync1_ = true;
  }
  if (dp_arst_n) {
    dp_sync2_ = dp_sync1_;
    dp_sync1_ = true;
  }
  ++cycle_;
}

// ----------------------------------------------------------------------------
// Words
// ----------------------------------------------------------------------------
void LqModel::accept_word(const std::vector<int>& raw) {
  const uint64_t now = cycle_;

  // Pending commit attaches to this word
  if (pending_ && !pending_applied_) {
    datapath_.set_active(pending_set_);
    ++commit_count_;
    pending_applied_ = true;
    pending_apply_cycle_ = now;
    visible_update_ = true;
    visible_update_cycle_ = now + 2;
  }

  LqWord word;
  const int phase_before = datapath_.phase();
  word.port_cycle = now;
  word.index = word_index_++;
  datapath_.process(raw, word);
  word.tag = static_cast<int>(commit_count_ & 3);
  word.known = !trims_unknown_ && !dp_unknown_;
  dp_unknown_ = false;
  outputs_.push_back({now + static_cast<uint64_t>(latency()), true, word.known, word.levels});

  // Saturation
  uint32_t full_scale = 0;
  for (int n = 0; n < lanes_; ++n)
    if (raw[n] == -64 || raw[n] == 63) ++full_scale;
  if (full_scale) {
    if (sat_cleared_ && now <= sat_clear_cycle_)
      sat_ambiguous_.push_back({now, full_scale});
    else
      sat_recent_.push_back({now, full_scale});
    raise_irq(kIrqSat, now + 2, now + 7);
  }

  // Loss of signal
  uint32_t loud = 0;
  for (int n = 0; n < lanes_; ++n)
    if (std::abs(word.trimmed[n]) >= regs_.los_level) ++loud;
  ++los_words_;
  los_count_ += loud;
  if (los_words_ >= static_cast<uint32_t>(regs_.los_window)) {
    if (los_state_ && los_count_ >= regs_.los_off) {
      los_state_ = false;
      los_changes_.push_back({now + kLosDelay, false});
      raise_irq(kIrqLosClear, now + kLosDelay, now + kLosDelay + 2);
    } else if (!los_state_ && los_count_ < regs_.los_on) {
      los_state_ = true;
      los_changes_.push_back({now + kLosDelay, true});
      raise_irq(kIrqLosSet, now + kLosDelay, now + kLosDelay + 2);
    }
    los_words_ = 0;
    los_count_ = 0;
  }

  // Calibration
  if (cal_busy_) {
    int sums[kSubAdc] = {};
    for (int n = 0; n < lanes_; ++n) {
      int x = word.trimmed[n];
      sums[(phase_before + n) % kSubAdc] += (x > 0) - (x < 0);
    }
    int limit = 1 << regs_.cal_shift;
    for (int k = 0; k < kSubAdc; ++k) {
      cal_acc_[k] += sums[k];
      if (cal_acc_[k] >= limit) {
        datapath_.set_trim(k, std::min(63, datapath_.trim(k) + 1));
        cal_acc_[k] = 0;
      } else if (cal_acc_[k] <= -limit) {
        datapath_.set_trim(k, std::max(-64, datapath_.trim(k) - 1));
        cal_acc_[k] = 0;
      }
    }
    if (--cal_left_ == 0) {
      cal_busy_ = false;
      cal_ended_ = true;
      cal_end_cycle_ = now;
      raise_irq(kIrqCalDone, now + 1, now + 10);
    }
  }

  if (word_hook_) word_hook_(word);
}

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
void LqModel::raise_irq(int bit, uint64_t earliest, uint64_t latest) {
  irq_events_.push_back({bit, earliest, latest});
}

void LqModel::update_irq(uint64_t now) {
  for (auto it = irq_events_.begin(); it != irq_events_.end();) {
    if (now >= it->latest) {
      irq_status_ |= 1u << it->bit;
      irq_unknown_ &= ~(1u << it->bit);
      it = irq_events_.erase(it);
    } else {
      ++it;
    }
  }
}

bool LqModel::pending_now() const { return pending_; }

bool LqModel::cal_uncertain() const {
  if (cal_busy_ && cal_left_ <= 4) return true;
  return cal_ended_ && cycle_ <= cal_end_cycle_ + 10;
}

void LqModel::sat_range(uint64_t access, uint32_t& low, uint32_t& high) const {
  uint64_t sure = sat_base_;
  uint64_t maybe = sat_base_;
  for (const auto& entry : sat_ambiguous_) maybe += entry.second;
  for (const auto& entry : sat_recent_) {
    if (entry.first + 5 <= access) sure += entry.second;
    maybe += entry.second;
  }
  low = static_cast<uint32_t>(std::min<uint64_t>(sure, 0xFFFFFFFFull));
  high = static_cast<uint32_t>(std::min<uint64_t>(maybe, 0xFFFFFFFFull));
}

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
void LqModel::apb_access(const In& in, Out& out) {
  out.access = true;
  if (in.pwrite) {
    bool known = true;
    out.pslverr = apb_write(in.paddr & 0xFFF, in.pwdata, known);
    out.pslverr_known = known;
  } else {
    apb_read(in.paddr & 0xFFF, out);
  }
}

static bool in_block(uint32_t addr, uint32_t base, int count) {
  return addr >= base && addr < base + 4u * count && (addr & 3) == 0;
}

// Returns pslverr
bool LqModel::apb_write(uint32_t addr, uint32_t data, bool& known) {
  const bool dp = dp_active_;

  if (addr == kRegCtrl) {
    regs_.ctrl_dp_reset = data & 1;
    return false;
  }

  if (addr == kRegCmd) {
    if (data & ~kCmdBuiltMask) return true;
    bool refused = false;
    if (data & kCmdCommit) refused |= dp || pending_now();
    if (data & kCmdSatClear) refused |= dp;
    if (data & kCmdCalStart) {
      refused |= dp || cal_busy_;
      if (cal_uncertain()) known = false;
    }
    if (data & kCmdGateClear) refused |= dp;
    if (refused) return true;

    if (data & kCmdCommit) {
      const int main_pos = datapath_.main_pos();
      pending_set_ = shadow_;
      for (int i = 0; i < kTaps; ++i) {
        bool gate = regs_.gate_en && i != main_pos &&
                    (shadow_.gated[i] || std::abs(shadow_.coef[i]) < regs_.gate_thresh);
        shadow_.gated[i] = gate;
        pending_set_.gated[i] = gate;
        if (gate) pending_set_.coef[i] = 0;
      }
      pending_ = true;
      pending_applied_ = false;
    }
    if (data & kCmdSatClear) {
      sat_cleared_ = true;
      sat_clear_cycle_ = cycle_;
      // Words of the four cycles up to the clear may survive it, including
      // words left undecided by an earlier clear
      std::vector<std::pair<uint64_t, uint32_t>> kept;
      for (const auto& entry : sat_ambiguous_)
        if (entry.first + 3 >= cycle_) kept.push_back(entry);
      for (const auto& entry : sat_recent_)
        if (entry.first + 3 >= cycle_) kept.push_back(entry);
      sat_ambiguous_ = kept;
      sat_base_ = 0;
      sat_recent_.clear();
    }
    if (data & kCmdCalStart) {
      cal_busy_ = true;
      cal_left_ = regs_.cal_words;
      cal_ended_ = false;
      std::fill(cal_acc_, cal_acc_ + kSubAdc, 0);
      trims_unknown_ = true;
      if (cal_left_ == 0) {
        cal_busy_ = false;
        cal_ended_ = true;
        cal_end_cycle_ = cycle_;
        known = false;
      }
    }
    if (data & kCmdGateClear)
      for (int i = 0; i < kTaps; ++i) shadow_.gated[i] = false;
    return false;
  }

  if (addr == kRegIrqStatus) {
    for (int bit = 0; bit < 4; ++bit) {
      if (!((data >> bit) & 1)) continue;
      bool ambiguous = false;
      for (auto it = irq_events_.begin(); it != irq_events_.end();) {
        if (it->bit == bit && cycle_ + 1 >= it->earliest && cycle_ < it->latest) {
          ambiguous = true;
          it = irq_events_.erase(it);
        } else {
          ++it;
        }
      }
      irq_status_ &= ~(1u << bit);
      if (ambiguous)
        irq_unknown_ |= 1u << bit;
      else
        irq_unknown_ &= ~(1u << bit);
    }
    return false;
  }

  if (addr == kRegIrqEnable) {
    regs_.irq_enable = data & kIrqBuiltMask;
    return false;
  }

  if (in_block(addr, kRegTrim0, 4)) {
    if (dp || cal_busy_) {
      if (cal_uncertain()) known = false;
      return true;
    }
    if (cal_uncertain()) known = false;
    int first = static_cast<int>((addr - kRegTrim0) / 4) * 4;
    for (int b = 0; b < 4; ++b) datapath_.set_trim(first + b, sign_extend(data >> (8 * b), 7));
    return false;
  }

  switch (addr) {
    case kRegLosLevel:
      regs_.los_level = data & 0x3F;
      return false;
    case kRegLosWindow:
      if ((data & 0xFFFF) == 0) return true;
      regs_.los_window = data & 0xFFFF;
      return false;
    case kRegLosOn:
      regs_.los_on = data & 0xFFFFFF;
      return false;
    case kRegLosOff:
      regs_.los_off = data & 0xFFFFFF;
      return false;
    case kRegCalWords:
      regs_.cal_words = data & 0xFFFFFF;
      return false;
    case kRegCalShift:
      if ((data & 0xF) > static_cast<uint32_t>(kCalShiftMax)) return true;
      regs_.cal_shift = data & 0xF;
      return false;
    case kRegMainPos:
      if ((data & 7) < 1 || (data & 7) > 4) return true;
      regs_.main_pos = data & 7;
      return false;
    case kRegGateThresh:
      regs_.gate_thresh = data & 0xFF;
      return false;
    case kRegGateCtrl:
      regs_.gate_en = data & 1;
      return false;
    default:
      break;
  }

  if (in_block(addr, kRegThreshInit0, kThr)) {
    regs_.thresh_init[(addr - kRegThreshInit0) / 4] = sign_extend(data, 10);
    return false;
  }

  // Shadow set
  const bool shadow_h1 = addr == kRegShadowH1 && dfe_;
  if (in_block(addr, kRegShadowC0, kTaps) || shadow_h1 || in_block(addr, kRegShadowT0, kThr)) {
    if (dp || pending_now()) return true;
    if (in_block(addr, kRegShadowC0, kTaps))
      shadow_.coef[(addr - kRegShadowC0) / 4] = sign_extend(data, 9);
    else if (shadow_h1)
      shadow_.h1 = sign_extend(data, 9);
    else
      shadow_.thr[(addr - kRegShadowT0) / 4] = sign_extend(data, 10);
    return false;
  }

  // Read-only registers and everything unmapped
  return true;
}

void LqModel::apb_read(uint32_t addr, Out& out) {
  out.prdata_mask = 0xFFFFFFFFu;
  uint32_t value = 0;
  const bool dp = dp_active_;

  auto field = [](int v, int width) {
    return static_cast<uint32_t>(sign_extend(static_cast<uint32_t>(v), width));
  };

  if (in_block(addr, kRegTrim0, 4)) {
    int first = static_cast<int>((addr - kRegTrim0) / 4) * 4;
    for (int b = 0; b < 4; ++b)
      value |= (static_cast<uint32_t>(datapath_.trim(first + b)) & 0x7F) << (8 * b);
    if (trims_unknown_ || cal_busy_) out.prdata_mask = 0;
    out.prdata = value;
    return;
  }

  if (in_block(addr, kRegShadowC0, kTaps) || (addr == kRegShadowH1 && dfe_) ||
      in_block(addr, kRegShadowT0, kThr) || in_block(addr, kRegActiveC0, kTaps) ||
      (addr == kRegActiveH1 && dfe_) || in_block(addr, kRegActiveT0, kThr) ||
      addr == kRegActiveGated || addr == kRegShadowGated || addr == kRegCommitCount) {
    if (in_block(addr, kRegShadowC0, kTaps))
      value = field(shadow_.coef[(addr - kRegShadowC0) / 4], 9);
    else if (addr == kRegShadowH1)
      value = field(shadow_.h1, 9);
    else if (in_block(addr, kRegShadowT0, kThr))
      value = field(shadow_.thr[(addr - kRegShadowT0) / 4], 10);
    else if (in_block(addr, kRegActiveC0, kTaps)) {
      int i = (addr - kRegActiveC0) / 4;
      value = field(visible_active_.gated[i] ? 0 : visible_active_.coef[i], 9);
    } else if (addr == kRegActiveH1)
      value = field(visible_active_.h1, 9);
    else if (in_block(addr, kRegActiveT0, kThr))
      value = field(visible_active_.thr[(addr - kRegActiveT0) / 4], 10);
    else if (addr == kRegActiveGated || addr == kRegShadowGated) {
      const LqCoefSet& set = addr == kRegActiveGated ? visible_active_ : shadow_;
      for (int i = 0; i < kTaps; ++i)
        if (set.gated[i]) value |= 1u << i;
    } else
      value = visible_count_;
    if (dp) out.prdata_mask = 0;
    out.prdata = value;
    return;
  }

  switch (addr) {
    case kRegId:
      value = kIdValue;
      break;
    case kRegConfig:
      value = (dfe_ ? 1u : 0u) | (static_cast<uint32_t>(lanes_) << 8) |
              (static_cast<uint32_t>(kVersionMinor) << 16) |
              (static_cast<uint32_t>(kVersionMajor) << 24);
      break;
    case kRegCtrl:
      value = regs_.ctrl_dp_reset ? 1 : 0;
      break;
    case kRegCmd:
      value = 0;
      break;
    case kRegIrqStatus: {
      value = irq_status_;
      uint32_t uncertain = irq_unknown_;
      for (const IrqEvent& event : irq_events_)
        if (cycle_ >= event.earliest) uncertain |= 1u << event.bit;
      out.prdata_mask &= ~uncertain;
      break;
    }
    case kRegIrqEnable:
      value = regs_.irq_enable;
      break;
    case kRegStatus:
      value = (los_pin_ ? kStatusLos : 0) | (cal_busy_ ? kStatusCalBusy : 0) |
              (dp ? kStatusDpReset : 0) | (pending_now() ? kStatusPending : 0) |
              ((visible_count_ & 3) << kStatusTagLsb);
      if (cal_uncertain()) out.prdata_mask &= ~kStatusCalBusy;
      if (trims_unknown_) out.prdata_mask &= ~kStatusLos;
      break;
    case kRegSatCount:
      out.range = true;
      sat_range(cycle_, out.range_low, out.range_high);
      value = out.range_low;
      out.prdata_mask = 0;
      break;
    case kRegLosLevel:
      value = static_cast<uint32_t>(regs_.los_level);
      break;
    case kRegLosWindow:
      value = static_cast<uint32_t>(regs_.los_window);
      break;
    case kRegLosOn:
      value = regs_.los_on;
      break;
    case kRegLosOff:
      value = regs_.los_off;
      break;
    case kRegCalWords:
      value = regs_.cal_words;
      break;
    case kRegCalShift:
      value = static_cast<uint32_t>(regs_.cal_shift);
      break;
    case kRegMainPos:
      value = static_cast<uint32_t>(regs_.main_pos);
      break;
    case kRegGateThresh:
      value = static_cast<uint32_t>(regs_.gate_thresh);
      break;
    case kRegGateCtrl:
      value = regs_.gate_en ? 1 : 0;
      break;
    default:
      if (in_block(addr, kRegThreshInit0, kThr)) {
        value = field(regs_.thresh_init[(addr - kRegThreshInit0) / 4], 10);
        break;
      }
      out.pslverr = true;
      out.prdata_mask = 0;
      break;
  }
  out.prdata = value;
}
