// ============================================================================
// lq_model_adapt.cpp : adaptation cycle model
// ============================================================================
#include <algorithm>

#include "lq_model.h"

using namespace lq;

// ============================================================================
// Arithmetic
// ============================================================================
int32_t LqAdapt::saturate_acc(int64_t value) {
  const int64_t high = (int64_t(1) << (kAccW - 1)) - 1;
  const int64_t low = -(int64_t(1) << (kAccW - 1));
  return static_cast<int32_t>(value > high ? high : (value < low ? low : value));
}

// R_W(acc) = sat_W(floor((acc + 2^(F-1)) / 2^F)), F = 22 - W
int LqAdapt::round_param(int32_t acc, int width) {
  const int frac = kAccW - width;
  const int64_t value = (static_cast<int64_t>(acc) + (int64_t(1) << (frac - 1))) >> frac;
  const int64_t high = (int64_t(1) << (width - 1)) - 1;
  const int64_t low = -(int64_t(1) << (width - 1));
  return static_cast<int>(value > high ? high : (value < low ? low : value));
}

LqAccumulators LqAdapt::cold(const LqAdaptConfig& cfg) {
  LqAccumulators acc;
  acc.coef[cfg.main_pos] = kUnity << (kAccW - 9);
  for (int j = 0; j < kThr; ++j) acc.thr[j] = cfg.thresh_init[j] * (1 << (kAccW - 10));
  for (int s = 0; s < kLevels; ++s) acc.level[s] = cfg.level_init[s] * (1 << (kAccW - 10));
  return acc;
}

// PAM4 levels of mean magnitude A / 4 LSB through the unity main tap
void LqAdapt::seed(LqAccumulators& acc, int ampl) {
  const int level[kLevels] = {sat10(-3 * ampl), sat10(-ampl), sat10(ampl), sat10(3 * ampl)};
  const int thr[kThr] = {sat10(-2 * ampl), 0, sat10(2 * ampl)};
  for (int s = 0; s < kLevels; ++s) acc.level[s] = level[s] * (1 << (kAccW - 10));
  for (int j = 0; j < kThr; ++j) acc.thr[j] = thr[j] * (1 << (kAccW - 10));
}

void LqAdapt::update(LqAccumulators& acc, const LqSlot* slots, const int levels[kLevels],
                     const int thr[kThr], uint32_t steps, bool en_ffe, bool en_h1, bool en_level,
                     int main_pos, uint32_t gated, bool dfe) {
  const int step_c = steps & 15;
  const int step_h = (steps >> 4) & 15;
  const int step_l = (steps >> 8) & 15;
  const int step_t = (steps >> 12) & 15;

  // Error signs
  int sgn[kAdaptLanes];
  for (int j = 0; j < kAdaptLanes; ++j) sgn[j] = sign(slots[j].yhat - levels[slots[j].level]);

  // FFE taps
  if (en_ffe) {
    for (int i = 0; i < kTaps; ++i) {
      if (i == main_pos || ((gated >> i) & 1)) continue;
      int64_t sum = 0;
      for (int j = 0; j < kAdaptLanes; ++j) sum += sgn[j] * slots[j].window[i];
      acc.coef[i] = saturate_acc(acc.coef[i] - sum * (int64_t(1) << step_c));
    }
  }

  // h1
  if (en_h1 && dfe) {
    int64_t sum = 0;
    for (int j = 0; j < kAdaptLanes; ++j) sum += sgn[j] * kAmplitude[slots[j].previous];
    acc.h1 = saturate_acc(acc.h1 + sum * (int64_t(1) << step_h));
  }

  // Levels and thresholds
  if (en_level) {
    for (int s = 0; s < kLevels; ++s) {
      int64_t sum = 0;
      for (int j = 0; j < kAdaptLanes; ++j)
        if (slots[j].level == s) sum += sgn[j];
      acc.level[s] = saturate_acc(acc.level[s] + sum * (int64_t(1) << step_l));
    }
    for (int j = 0; j < kThr; ++j) {
      const int middle = (levels[j] + levels[j + 1]) >> 1;
      acc.thr[j] = saturate_acc(acc.thr[j] + sign(middle - thr[j]) * (int64_t(1) << step_t));
    }
  }
}

// ============================================================================
// Cycle model
// ============================================================================
LqAdapt::LqAdapt(int lanes, bool dfe)
    : lanes_(lanes), dfe_(dfe), delay_(dfe ? kErrDfe : kErrFfe) {
  reset();
}

void LqAdapt::reset() {
  acc_ = LqAccumulators();
  rotation_ = 0;
  sel_f1_ = 0;
  update_f1_ = false;
  words_ = 0;
  update_count_ = 0;
  interval_ = 0;
  release_count_ = 0;
  release_tokens_ = 0;
  acq_done_ = false;
  release_ = false;
  unknown_ = false;
  entries_.clear();
  shadow_writes_.clear();
  commits_.clear();
  tim_valid_ = false;
}

bool LqAdapt::gate_enable(const In& in) const {
  return in.cfg.gate_en && in.ctl.track && acq_done_ && !release_;
}

void LqAdapt::outputs(const In& in, Out& out) const {
  out = Out();
  if (!in.rst_n) return;

  out.sel_f1 = sel_f1_;
  for (int s = 0; s < kLevels; ++s) out.levels[s] = level(s);
  out.update_count = update_count_;
  out.acq_done = acq_done_;
  out.release = release_;

  // Shadow write and commit of an interval's last token
  if (!shadow_writes_.empty() && shadow_writes_.front().cycle == cycle_ && !in.ctl.halt_a) {
    out.shadow_write = true;
    for (int i = 0; i < kTaps; ++i) out.shadow_coef[i] = round_param(acc_.coef[i], 9);
    out.shadow_h1 = round_param(acc_.h1, kH1W);
    for (int j = 0; j < kThr; ++j) out.shadow_thr[j] = round_param(acc_.thr[j], 10);
  }
  if (!commits_.empty() && commits_.front().cycle == cycle_ && !in.ctl.halt_a) {
    out.commit = true;
    out.gate_enable = gate_enable(in);
    out.gate_clear = out.gate_enable && in.cfg.gate_period != 0 &&
                     std::min(release_count_ + 1, kReleaseCountMax) >= in.cfg.gate_period;
  }

  // Timing token, dropped by halt_t in its own cycle
  if (tim_valid_ && !in.ctl.halt_t) {
    out.tim_valid = true;
    out.tim_track = tim_track_;
    std::copy(&tim_x_[0][0], &tim_x_[0][0] + 2 * kAdaptLanes, &out.tim_x[0][0]);
    std::copy(&tim_dec_[0][0], &tim_dec_[0][0] + 2 * kAdaptLanes, &out.tim_dec[0][0]);
  }
}

void LqAdapt::clock(const In& in, bool accept) {
  if (!in.rst_n) {
    reset();
    in_reset_ = true;
    ++cycle_;
    return;
  }
  const bool cold_start = in_reset_;
  in_reset_ = false;

  Out out;
  outputs(in, out);
  bool acq_next = acq_done_;
  bool release_next = release_;

  // Halts discard every token in flight
  for (Entry& entry : entries_) {
    if (in.ctl.halt_a) entry.adapt = false;
    if (in.ctl.halt_t && cycle_ + 1 <= entry.selected + delay_) entry.timing = false;
  }

  // Word at the decision stage, with L and T held in t + D
  bool tim_next = false;
  if (in.dec_valid) {
    auto it = std::find_if(entries_.begin(), entries_.end(),
                           [](const Entry& entry) { return !entry.decided; });
    if (it == entries_.end()) {
      ++protocol_errors_;
    } else {
      Entry& entry = *it;
      if (entry.selected + delay_ - 2 != cycle_) ++protocol_errors_;
      entry.decided = true;
      for (int s = 0; s < kLevels; ++s) entry.levels[s] = level(s);
      for (int j = 0; j < kThr; ++j) entry.thr[j] = threshold(j);
      for (int j = 0; j < kAdaptLanes; ++j) {
        const int lane = entry.rotation + j * lanes_ / kAdaptLanes;
        LqSlot& slot = entry.slots[j];
        slot.level = in.dec_level[lane] & 3;
        slot.previous = lane ? (in.dec_level[lane - 1] & 3) : (in.dec_previous & 3);
        slot.yhat = in.dec_yhat[j];
      }
      if (entry.timing) {
        tim_next = true;
        if (!entry.known) unknown_ = true;
        tim_track_ = entry.track;
        for (int j = 0; j < kAdaptLanes; ++j) {
          tim_x_[j][0] = entry.slots[j].window[in.main_pos];
          tim_x_[j][1] = entry.slots[j].window[in.main_pos + 1];
          tim_dec_[j][0] = entry.slots[j].level;
          tim_dec_[j][1] = entry.slots[j].previous;
        }
      }
    }
  }

  // Token applied at the end of t + D + 2
  while (!entries_.empty() && entries_.front().selected + delay_ <= cycle_) {
    Entry entry = entries_.front();
    entries_.pop_front();
    if (entry.selected + delay_ != cycle_ || !entry.adapt) continue;
    if (!entry.decided) {
      ++protocol_errors_;
      continue;
    }
    update(acc_, entry.slots, entry.levels, entry.thr,
           entry.track ? in.cfg.step_trk : in.cfg.step_acq, in.ctl.en_ffe, in.ctl.en_h1,
           in.ctl.en_level, in.main_pos, in.shadow_gated, dfe_);
    ++update_count_;
    if (!entry.known) unknown_ = true;

    if (release_) {
      ++release_tokens_;
      if (release_tokens_ >= std::max<uint32_t>(1, in.cfg.gate_length)) release_next = false;
    }

    if (in.cfg.commit_intvl != 0) {
      if (++interval_ >= in.cfg.commit_intvl) {
        interval_ = 0;
        shadow_writes_.push_back({cycle_ + 1, entry.track});
        commits_.push_back({cycle_ + 2, entry.track});
      }
    } else {
      interval_ = 0;
    }
  }
  if (!in.ctl.run_a || in.cfg.commit_intvl == 0) interval_ = 0;

  // Shadow write and commit of this cycle
  while (!shadow_writes_.empty() && shadow_writes_.front().cycle <= cycle_) shadow_writes_.pop_front();
  while (!commits_.empty() && commits_.front().cycle <= cycle_) {
    const Scheduled commit = commits_.front();
    commits_.pop_front();
    if (commit.cycle != cycle_ || !out.commit || !accept) continue;
    if (!commit.track) acq_next = true;
    if (out.gate_enable) {
      release_count_ = std::min(release_count_ + 1, kReleaseCountMax);
      if (in.cfg.gate_period != 0 && release_count_ >= in.cfg.gate_period) {
        release_count_ = 0;
        release_next = true;
        release_tokens_ = 0;
      }
    }
  }

  // Selection of the word at I2
  if (!in.valid_i2) update_f1_ = false;
  if (in.valid_i2) {
    Entry entry;
    entry.selected = cycle_;
    const bool cadence = !in.ctl.track || words_ % kTrackDiv == 0;
    entry.adapt = cadence && !in.ctl.halt_a;
    entry.timing = cadence && !in.ctl.halt_t;
    entry.update = entry.adapt || entry.timing;
    entry.track = in.ctl.track;
    entry.known = in.known_i2;
    entry.rotation = rotation_;
    for (int j = 0; j < kAdaptLanes; ++j) {
      const int lane = rotation_ + j * lanes_ / kAdaptLanes;
      for (int i = 0; i < kTaps; ++i) entry.slots[j].window[i] = in.extended[lane + kHist - i];
    }
    sel_f1_ = rotation_;
    update_f1_ = entry.update;
    if (entry.update) rotation_ = (rotation_ + 1) % (lanes_ / kAdaptLanes);
    ++words_;
    entries_.push_back(entry);
  }

  // Cold start or seed, then software writes, which win over both
  if (cold_start) acc_ = cold(in.cfg);
  if (in.seed) seed(acc_, in.seed_ampl);
  if (in.shadow_write) {
    const int index = in.shadow_index;
    if (index < kTaps)
      acc_.coef[index] = sign_extend(in.shadow_data, 9) * (1 << (kAccW - 9));
    else if (index == kTaps)
      acc_.h1 = dfe_ ? sign_extend(in.shadow_data, kH1W) * (1 << (kAccW - kH1W)) : 0;
    else if (index <= kTaps + kThr)
      acc_.thr[index - kTaps - 1] = sign_extend(in.shadow_data, 10) * (1 << (kAccW - 10));
  }

  tim_valid_ = tim_next;
  acq_done_ = acq_next;
  release_ = release_next;
  ++cycle_;
}
