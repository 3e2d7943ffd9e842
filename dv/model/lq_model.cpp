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

LqCoefSet lq_cold_set(int main_pos, const int thresh_init[kThr]) {
  LqCoefSet set;
  set.coef[main_pos] = kUnity;
  for (int j = 0; j < kThr; ++j) set.thr[j] = thresh_init[j];
  return set;
}

void LqDatapath::cold_start(int main_pos, const int thresh_init[kThr]) {
  main_pos_ = main_pos;
  active_ = lq_cold_set(main_pos, thresh_init);
  std::fill(trim_, trim_ + kSubAdc, 0);
  std::fill(extended_.begin(), extended_.end(), 0);
  phase_ = 0;
  carry_ = 0;
  last_level_ = 0;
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
    if (z >= set.thr[j] + h1_offset(set.h1, kAmplitude[previous])) ++level;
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
  word.extended = extended_;

  // Decisions
  word.carry_in = carry_;
  word.previous_level = last_level_;
  int previous = carry_;
  for (int n = 0; n < lanes_; ++n) {
    int z = word.z[n];
    if (dfe_) {
      word.yhat[n] = z - h1_offset(active_.h1, kAmplitude[previous]);
      previous = dfe_level(z, previous, active_);
    } else {
      word.yhat[n] = z;
      previous = slice(z, active_.thr);
    }
    word.levels[n] = static_cast<uint8_t>(previous);
  }
  carry_ = dfe_ ? previous : 0;
  last_level_ = previous;
  word.main_pos = main_pos_;

  // History and interleave phase
  std::copy(extended_.end() - kHist, extended_.end(), extended_.begin());
  phase_ = (phase_ + lanes_) % kSubAdc;
}

// ============================================================================
// Cycle model
// ============================================================================
LqModel::LqModel(int lanes, bool dfe, int timing_bias_reset)
    : lanes_(lanes),
      dfe_(dfe),
      timing_bias_reset_(timing_bias_reset),
      datapath_(lanes, dfe),
      adapt_(lanes, dfe),
      seq_(dfe) {
  hard_reset_registers();
  cold_start();
}

void LqModel::hard_reset_registers() {
  regs_ = Registers();
  regs_.los_on = static_cast<uint32_t>(lanes_ * kLosOnPerLane);
  regs_.los_off = static_cast<uint32_t>(lanes_ * kLosOffPerLane);
  regs_.timing_bias = sign_extend(static_cast<uint32_t>(timing_bias_reset_), kTimingBiasWidth);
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
  los_windows_.clear();
  los_words_ = 0;
  los_count_ = 0;
  los_word_pending_ = false;
  sat_base_ = 0;
  sat_ambiguous_.clear();
  sat_cleared_ = false;
  sat_recent_.clear();
  cal_busy_ = false;
  cal_taking_ = false;
  cal_left_ = 0;
  cal_ampl_ = 0;
  cal_ampl_written_ = false;
  cal_ampl_updates_.clear();
  cal_recent_.clear();
  trim_changes_.clear();
  std::fill(trim_next_, trim_next_ + kSubAdc, 0);
  seed_now_ = false;
  trims_unknown_ = false;
  pending_ = false;
  pending_applied_ = false;
  visible_updates_.clear();
  commit_count_ = 0;
  visible_count_ = 0;
  for (int k = 0; k < kSubAdc; ++k) datapath_.set_trim(k, 0);

  // Loop units, reset from the first cycle of the reset
  adapt_.clock(LqAdapt::In(), false);
  timing_.clock(LqTiming::In());
  seq_.clock(LqSequencer::In());
  flight_.clear();
  valid_i1_ = false;
  loop_unknown_ = false;
  mon_unknown_ = false;
  monitor_.reset();
  mon_copy_ = LqMonitorSums();
  mon_count_ = 0;
  mon_copies_.clear();
  prbs_history_ = 0;
  prbs_words_.clear();
  prbs_ = LqPrbsState();
  prbs_hi_copy_ = 0;
  prbs_unknown_ = false;
}

void LqModel::cold_start() {
  datapath_.cold_start(regs_.main_pos, regs_.thresh_init);
  shadow_ = datapath_.active();
  visible_active_ = shadow_;
  commit_count_ = 0;
  visible_count_ = 0;
  pending_ = false;
  pending_applied_ = false;
  visible_updates_.clear();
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
  dp_first_ = !dp_active_ && dp_was_active_;
  if (dp_active_)
    datapath_reset();
  else if (dp_first_)
    cold_start();
  dp_was_active_ = dp_active_;

  // Scheduled state
  update_irq(now);
  if (pending_ && pending_applied_ && now >= pending_apply_cycle_ + 2) pending_ = false;
  while (!visible_updates_.empty() && visible_updates_.front().cycle <= now) {
    visible_active_ = visible_updates_.front().set;
    visible_count_ = visible_updates_.front().count;
    visible_updates_.pop_front();
  }
  while (!los_changes_.empty() && los_changes_.front().first <= now) {
    los_pin_ = los_changes_.front().second;
    los_changes_.pop_front();
  }
  while (!sat_recent_.empty() && sat_recent_.front().first + 5 <= now) {
    sat_base_ += sat_recent_.front().second;
    sat_recent_.pop_front();
  }
  while (!mon_copies_.empty() && mon_copies_.front().cycle <= now) {
    mon_copy_ = mon_copies_.front().sums;
    ++mon_count_;
    mon_copies_.pop_front();
  }

  // Calibration results due in this cycle
  while (!trim_changes_.empty() && trim_changes_.front().cycle <= now) {
    datapath_.set_trim(trim_changes_.front().sub, trim_changes_.front().value);
    trim_changes_.pop_front();
  }
  while (!cal_ampl_updates_.empty() && cal_ampl_updates_.front().first <= now) {
    cal_ampl_ = cal_ampl_updates_.front().second;
    cal_ampl_updates_.pop_front();
  }
  seed_now_ = false;
  if (cal_busy_ && !cal_taking_ && now >= cal_busy_until_) {
    cal_busy_ = false;
    seed_now_ = cal_ampl_written_;
  }

  // State held in this cycle
  const Registers held = regs_;
  uint32_t held_gated = 0;
  for (int i = 0; i < kTaps; ++i)
    if (shadow_.gated[i]) held_gated |= 1u << i;
  held_cal_busy_ = cal_busy_;
  ctl_ = LqSequencer::controls(held.seq_ctrl & kSeqEnable, seq_.step(), seq_.word_count(),
                               held.seq_len[kSeqFfe - kSeqOffset], held.adapt_ctrl,
                               held.timing_ctrl, los_pin_, dfe_);
  loop_writes_ = LoopWrites();
  if (loop_unknown_) irq_unknown_ |= (1u << kIrqPhaseRail) | (1u << kIrqSeqDone);
  judge_los(held);

  // Port outputs
  out = Out();
  out.pready = !reg_reset;
  out.los = los_pin_;
  out.los_known = !trims_unknown_;
  out.phase_code = timing_.phase_code();
  out.phase_known = !loop_unknown_;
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

  // APB access, the loop units at the edge, then the ADC word of this cycle
  if (in.psel && in.penable && out.pready) apb_access(in, out);
  count_los_word();
  run_loops(held, held_gated);
  const bool accepted = in.adc_valid && !dp_active_ && in.samples;
  if (accepted) accept_word(*in.samples);
  valid_i1_ = accepted;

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
// Adaptation, timing recovery, monitor and sequencer
// ----------------------------------------------------------------------------
void LqModel::run_loops(const Registers& held, uint32_t held_gated) {
  const uint64_t now = cycle_;
  const bool rst_n = !dp_active_;
  const int delay = decision_delay();

  // Words at I2, F1 and the decision stage
  while (!flight_.empty() && flight_.front().word.port_cycle + delay < now) flight_.pop_front();
  Flight* at_i2 = nullptr;
  Flight* at_f1 = nullptr;
  Flight* at_dec = nullptr;
  for (Flight& flight : flight_) {
    const uint64_t t = flight.word.port_cycle;
    if (t + 2 == now) at_i2 = &flight;
    if (t + 3 == now) at_f1 = &flight;
    if (t + delay == now) at_dec = &flight;
  }

  // Adaptation inputs
  LqAdapt::In ain;
  ain.rst_n = rst_n;
  ain.ctl = ctl_;
  ain.cfg.step_acq = held.step_acq;
  ain.cfg.step_trk = held.step_trk;
  ain.cfg.commit_intvl = held.commit_intvl;
  for (int s = 0; s < kLevels; ++s) ain.cfg.level_init[s] = held.level_init[s];
  for (int j = 0; j < kThr; ++j) ain.cfg.thresh_init[j] = held.thresh_init[j];
  ain.cfg.gate_en = held.gate_en;
  ain.cfg.gate_period = held.gate_period;
  ain.cfg.gate_length = held.gate_length;
  ain.cfg.main_pos = held.main_pos;
  ain.main_pos = datapath_.main_pos();
  ain.shadow_gated = held_gated;
  ain.shadow_write = loop_writes_.shadow_write;
  ain.shadow_index = loop_writes_.shadow_index;
  ain.shadow_data = loop_writes_.shadow_data;
  ain.seed = seed_now_ && (held.adapt_ctrl & kAdaptSeed) && !ctl_.run_a;
  ain.seed_ampl = cal_ampl_last_;
  if (at_i2) {
    ain.valid_i2 = true;
    ain.extended = at_i2->word.extended.data();
    ain.known_i2 = at_i2->word.known;
  }
  int yhat[kAdaptLanes + 1] = {};
  if (at_dec) {
    const LqWord& word = at_dec->word;
    for (int j = 0; j < kAdaptLanes; ++j) yhat[j] = word.yhat[at_dec->sel + j * lanes_ / kAdaptLanes];
    yhat[kAdaptLanes] = word.yhat[word.index % lanes_];
    ain.dec_valid = true;
    ain.dec_level = word.levels.data();
    ain.dec_yhat = yhat;
    ain.dec_previous = word.previous_level;
  }
  LqAdapt::Out aout;
  adapt_.outputs(ain, aout);
  if (at_f1) at_f1->sel = aout.sel_f1;

  // Adaptation commit, accepted as for a software commit, then its shadow write
  bool commit_accepted = false;
  if (aout.commit) {
    commit_accepted = !pending_ || (pending_applied_ && pending_apply_cycle_ + 1 == now);
    if (commit_accepted) {
      commit_shadow(aout.gate_enable, held.gate_thresh, true);
      if (aout.gate_clear)
        for (int i = 0; i < kTaps; ++i) shadow_.gated[i] = false;
    }
  }
  if (aout.shadow_write) {
    for (int i = 0; i < kTaps; ++i) shadow_.coef[i] = aout.shadow_coef[i];
    if (dfe_) shadow_.h1 = aout.shadow_h1;
    for (int j = 0; j < kThr; ++j) shadow_.thr[j] = aout.shadow_thr[j];
  }

  // Timing recovery
  LqTiming::In tin;
  tin.rst_n = rst_n;
  tin.halt_t = ctl_.halt_t;
  tin.gain = held.timing_gain;
  tin.phase_step = held.phase_step;
  const int code = timing_.phase_code();
  const bool inward = held.timing_bias < 0 ? code > kPhaseMid : code < kPhaseMid;
  tin.bias = ctl_.bias_en || inward ? LqTiming::scaled_bias(held.timing_bias, cal_ampl_) : 0;
  tin.phase_write = loop_writes_.phase_write;
  tin.phase_data = loop_writes_.phase_data;
  tin.rail_clear = loop_writes_.rail_clear;
  tin.tim_valid = aout.tim_valid;
  tin.tim_track = aout.tim_track;
  std::copy(&aout.tim_x[0][0], &aout.tim_x[0][0] + 2 * kAdaptLanes, &tin.tim_x[0][0]);
  std::copy(&aout.tim_dec[0][0], &aout.tim_dec[0][0] + 2 * kAdaptLanes, &tin.tim_dec[0][0]);
  if (timing_.clock(tin)) raise_loop_irq(kIrqPhaseRail, now + 2);

  adapt_.clock(ain, commit_accepted);
  if (adapt_.unknown()) loop_unknown_ = true;

  // Monitor, with the levels held in t + D
  if (!rst_n) {
    monitor_.reset();
  } else if (!held.mon_en) {
    monitor_.disable();
  } else if (at_dec) {
    const LqWord& word = at_dec->word;
    const int lane = static_cast<int>(word.index % lanes_);
    if (!word.known || loop_unknown_) mon_unknown_ = true;
    if (monitor_.take(word.yhat[lane], word.levels[lane], aout.levels, held.mon_window))
      mon_copies_.push_back({now + 3, monitor_.finished()});
  }

  if (rst_n) run_prbs(held);

  // Sequencer
  LqSequencer::In sin;
  sin.rst_n = rst_n;
  sin.enable = held.seq_ctrl & kSeqEnable;
  sin.enable_next = regs_.seq_ctrl & kSeqEnable;
  sin.auto_start = held.seq_ctrl & kSeqAuto;
  sin.start = loop_writes_.seq_start;
  for (int s = 0; s < 4; ++s) sin.length[s] = held.seq_len[s];
  sin.los = los_pin_;
  sin.valid_i1 = valid_i1_;
  sin.cal_busy = held_cal_busy_;
  LqSequencer::Out sout;
  seq_.outputs(sin, sout);
  if (trims_unknown_ && rst_n && (seq_.step() != kSeqIdle || ctl_.run_a || ctl_.run_t))
    loop_unknown_ = true;
  if (sout.cal_start && !cal_busy_) start_calibration();
  if (seq_.clock(sin)) raise_loop_irq(kIrqSeqDone, now + 2);

  // Software gate clear acts after a commit of the same cycle
  if (loop_writes_.gate_clear)
    for (int i = 0; i < kTaps; ++i) shadow_.gated[i] = false;
}

void LqModel::run_prbs(const Registers& held) {
  const uint64_t now = cycle_;
  for (int v = kPrbsDelay - 1; v > 0; --v) prbs_en_held_[v] = prbs_en_held_[v - 1];
  prbs_en_held_[0] = held.prbs_en;

  // EN of this cycle, and EN as held in cycle u for the word on the output
  // port in u = now - 3
  const bool enable = held.prbs_en;
  const bool word_enable = prbs_en_held_[kPrbsDelay - 1];

  // Words up to c - 4 are cleared, the word of c - 3 is counted
  if (loop_writes_.prbs_clear) prbs_.count = 0;

  // Lock and run start again in every cycle with EN at 0, with or without words
  if (!enable) LqMonitor::prbs_word(prbs_, 0, lanes_, false);

  while (!prbs_words_.empty() && prbs_words_.front().cycle + 3 <= now) {
    const PrbsWord word = prbs_words_.front();
    prbs_words_.pop_front();
    if (word.cycle + 3 != now) continue;
    if (!word.known) prbs_unknown_ = true;
    // A word that left the port with EN at 0, or lands in a cycle with EN at
    // 0, is neither counted nor counted toward lock
    const bool raised = enable && word_enable && LqMonitor::prbs_word(prbs_, word.checks, lanes_, true);
    if (prbs_unknown_)
      irq_unknown_ |= 1u << kIrqPrbsErr;
    else if (raised)
      raise_irq(kIrqPrbsErr, now + 2, now + 2);
  }
}

// ----------------------------------------------------------------------------
// Words
// ----------------------------------------------------------------------------
void LqModel::count_los_word() {
  if (!los_word_pending_) return;
  los_word_pending_ = false;
  ++los_words_;
  los_count_ += los_word_loud_;
  if (los_words_ >= static_cast<uint32_t>(regs_.los_window)) {
    los_windows_.push_back({los_word_cycle_, los_count_});
    los_words_ = 0;
    los_count_ = 0;
  }
}

void LqModel::accept_word(const std::vector<int>& raw) {
  const uint64_t now = cycle_;

  // Pending commit attaches to this word
  if (pending_ && !pending_applied_) {
    datapath_.set_active(pending_set_);
    ++commit_count_;
    pending_applied_ = true;
    pending_apply_cycle_ = now;
    visible_updates_.push_back({now + 2, pending_set_, commit_count_});
  }

  LqWord word;
  const int phase_before = datapath_.phase();
  word.port_cycle = now;
  word.index = word_index_++;
  datapath_.process(raw, word);
  word.tag = static_cast<int>(commit_count_ & 3);
  word.known = !trims_unknown_ && !loop_unknown_;
  const uint64_t out_cycle = now + static_cast<uint64_t>(latency());
  outputs_.push_back({out_cycle, true, word.known, word.levels});

  // PRBS checks in the order the bits leave
  const int checks = LqMonitor::prbs_checks(prbs_history_, word.levels.data(), lanes_);
  prbs_words_.push_back({out_cycle, checks, word.known});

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

  // Loss of signal. The word is counted in the next cycle, after that
  // cycle's access, because LOS_WINDOW is taken as held two cycles after
  // the word's port cycle.
  uint32_t loud = 0;
  for (int n = 0; n < lanes_; ++n)
    if (std::abs(word.trimmed[n]) >= regs_.los_level) ++loud;
  los_word_pending_ = true;
  los_word_cycle_ = now;
  los_word_loud_ = loud;

  // Calibration
  CalWord taken;
  taken.cycle = now;
  for (int n = 0; n < lanes_; ++n) {
    const int k = (phase_before + n) % kSubAdc;
    taken.sum[k] += word.trimmed[n];
    ++taken.count[k];
    if (n < kCalAmplLanes) taken.magnitude += static_cast<uint32_t>(std::abs(word.trimmed[n]));
  }
  if (cal_taking_) calibration_word(taken);
  while (!cal_recent_.empty() && cal_recent_.front().cycle + kCalBack < now) cal_recent_.pop_front();
  cal_recent_.push_back(taken);

  if (word_hook_) word_hook_(word);
  flight_.push_back({std::move(word), 0});
}

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
void LqModel::raise_irq(int bit, uint64_t earliest, uint64_t latest) {
  irq_events_.push_back({bit, earliest, latest});
}

// An event of inexact loop state may come in another cycle or not at all, so
// its bit is left out of compare instead of being set
void LqModel::raise_loop_irq(int bit, uint64_t cycle) {
  if (loop_unknown_)
    irq_unknown_ |= 1u << bit;
  else
    raise_irq(bit, cycle, cycle);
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

// Commit accepted in this cycle, software or adaptation
void LqModel::commit_shadow(bool gate_enable, int gate_thresh, bool adaptation) {
  const int main_pos = datapath_.main_pos();
  const int kept = dfe_ && adaptation ? main_pos + 1 : main_pos;
  pending_set_ = shadow_;
  for (int i = 0; i < kTaps; ++i) {
    bool gate = gate_enable && i != main_pos && i != kept &&
                (shadow_.gated[i] || std::abs(shadow_.coef[i]) < gate_thresh);
    shadow_.gated[i] = gate;
    pending_set_.gated[i] = gate;
    if (gate) pending_set_.coef[i] = 0;
  }
  pending_ = true;
  pending_applied_ = false;
}

// 0 inside the dead band of 3/4 LSB, else floor((a + 2^(S-1)) / 2^S), with
// no rounding term for S = 0
int LqModel::calibration_step(int64_t sum, int shift) {
  const int64_t magnitude = sum < 0 ? -sum : sum;
  if (4 * magnitude < 3 * (int64_t(1) << shift)) return 0;
  const int64_t half = shift ? int64_t(1) << (shift - 1) : 0;
  const int64_t step = (sum + half) >> shift;
  return static_cast<int>(step < -128 ? -128 : (step > 127 ? 127 : step));
}

int LqModel::calibration_trim(int trim, int64_t sum, int shift) {
  return sat7(trim + calibration_step(sum, shift));
}

int LqModel::amplitude(uint64_t sum) {
  return static_cast<int>((sum + (uint64_t(1) << (kCalAmplShift - 1))) >> kCalAmplShift);
}

// The run takes the words of the three cycles before its start as well
void LqModel::start_calibration() {
  const uint64_t now = cycle_;
  cal_busy_ = true;
  cal_taking_ = true;
  cal_left_ = regs_.cal_words;
  cal_shift_ = regs_.cal_shift;
  cal_taken_ = 0;
  cal_ampl_sum_ = 0;
  cal_ampl_written_ = false;
  std::fill(cal_sum_, cal_sum_ + kSubAdc, 0);
  std::fill(cal_count_, cal_count_ + kSubAdc, 0);

  // CAL_WORDS 0: CAL_BUSY reads 1 in the cycle after the start only
  if (cal_left_ == 0) {
    cal_taking_ = false;
    cal_busy_until_ = now + 2;
    raise_irq(kIrqCalDone, now + 3, now + 3);
    return;
  }
  for (const CalWord& word : cal_recent_)
    if (cal_taking_ && word.cycle + kCalBack >= now) calibration_word(word);
}

// One word of a run. A correction is relative to the trim after every
// earlier correction, which may not have reached the datapath yet.
void LqModel::calibration_word(const CalWord& word) {
  const uint32_t block = uint32_t(1) << cal_shift_;
  for (int k = 0; k < kSubAdc; ++k) {
    cal_sum_[k] += word.sum[k];
    cal_count_[k] += word.count[k];
    if (cal_count_[k] < block) continue;
    const int step = calibration_step(cal_sum_[k], cal_shift_);
    if (step) {
      trim_next_[k] = sat7(trim_next_[k] + step);
      trim_changes_.push_back({word.cycle + kCalTrimDelay, k, trim_next_[k]});
    }
    cal_sum_[k] = 0;
    cal_count_[k] = 0;
  }

  // Amplitude
  cal_ampl_sum_ += word.magnitude;
  if (++cal_taken_ % kCalAmplWords == 0) {
    cal_ampl_last_ = amplitude(cal_ampl_sum_);
    cal_ampl_written_ = true;
    cal_ampl_sum_ = 0;
    cal_ampl_updates_.push_back(
        {word.cycle + kCalBusyDelay, static_cast<uint32_t>(cal_ampl_last_) | kCalAmplValid});
  }

  if (--cal_left_ == 0) {
    cal_taking_ = false;
    cal_busy_until_ = word.cycle + kCalBusyDelay;
    raise_irq(kIrqCalDone, cal_busy_until_ + 1, cal_busy_until_ + 1);
  }
}

// Windows ended three cycles ago meet LOS_ON and LOS_OFF as held now
void LqModel::judge_los(const Registers& held) {
  while (!los_windows_.empty() && los_windows_.front().cycle + kLosJudgeDelay <= cycle_) {
    const LosWindow window = los_windows_.front();
    los_windows_.pop_front();
    const uint64_t change = window.cycle + kLosDelay;
    if (los_state_ && window.count >= held.los_off) {
      los_state_ = false;
      los_changes_.push_back({change, false});
      raise_irq(kIrqLosClear, change + 1, change + 1);
    } else if (!los_state_ && window.count < held.los_on) {
      los_state_ = true;
      los_changes_.push_back({change, true});
      raise_irq(kIrqLosSet, change + 1, change + 1);
    }
  }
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
    if (data & kCmdCommit) {
      refused |= dp || pending_now() || ctl_.run_a;
      if (loop_unknown_) known = false;
    }
    if (data & kCmdSatClear) refused |= dp;
    if (data & kCmdCalStart) refused |= dp || cal_busy_;
    if (data & kCmdGateClear) refused |= dp;
    if (data & kCmdPrbsClear) refused |= dp;
    if (data & kCmdSeqStart) refused |= dp || !(regs_.seq_ctrl & kSeqEnable);
    if (refused) return true;

    if (data & kCmdCommit) commit_shadow(regs_.gate_en, regs_.gate_thresh, false);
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
    if (data & kCmdCalStart) start_calibration();
    if (data & kCmdGateClear) loop_writes_.gate_clear = true;
    if (data & kCmdPrbsClear) loop_writes_.prbs_clear = true;
    if (data & kCmdSeqStart) loop_writes_.seq_start = true;
    return false;
  }

  if (addr == kRegIrqStatus) {
    for (int bit = 0; bit < kIrqCount; ++bit) {
      if (!((data >> bit) & 1)) continue;
      bool ambiguous = false;
      for (auto it = irq_events_.begin(); it != irq_events_.end();) {
        // An event of exact cycle is kept, because its set wins over the clear
        if (it->bit == bit && it->earliest != it->latest && cycle_ + 1 >= it->earliest &&
            cycle_ < it->latest) {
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
    if (dp || cal_busy_) return true;
    int first = static_cast<int>((addr - kRegTrim0) / 4) * 4;
    for (int b = 0; b < 4; ++b) {
      trim_next_[first + b] = sign_extend(data >> (8 * b), 7);
      datapath_.set_trim(first + b, trim_next_[first + b]);
    }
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
      // Whether a running engine sees the new value is not specified
      if (cal_taking_ && regs_.cal_shift != cal_shift_) trims_unknown_ = true;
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
    if (loop_unknown_) known = false;
    if (dp || pending_now() || ctl_.run_a) return true;
    loop_writes_.shadow_write = true;
    loop_writes_.shadow_data = data;
    if (in_block(addr, kRegShadowC0, kTaps)) {
      loop_writes_.shadow_index = static_cast<int>((addr - kRegShadowC0) / 4);
      shadow_.coef[loop_writes_.shadow_index] = sign_extend(data, 9);
    } else if (shadow_h1) {
      loop_writes_.shadow_index = kTaps;
      shadow_.h1 = sign_extend(data, kH1W);
    } else {
      loop_writes_.shadow_index = kTaps + 1 + static_cast<int>((addr - kRegShadowT0) / 4);
      shadow_.thr[(addr - kRegShadowT0) / 4] = sign_extend(data, 10);
    }
    return false;
  }

  // Adaptation, timing, monitor and sequencer
  const int loop = write_loop_register(addr, data);
  if (loop >= 0) return loop != 0;

  // Read-only registers and everything unmapped
  return true;
}

// Returns -1 for an address outside these units, else pslverr
int LqModel::write_loop_register(uint32_t addr, uint32_t data) {
  const bool dp = dp_active_;
  switch (addr) {
    case kRegAdaptCtrl:
      regs_.adapt_ctrl = data & kAdaptCtrlMask;
      return 0;
    case kRegStepAcq:
      regs_.step_acq = data & 0xFFFF;
      return 0;
    case kRegStepTrk:
      regs_.step_trk = data & 0xFFFF;
      return 0;
    case kRegCommitIntvl:
      regs_.commit_intvl = data & 0xFFFF;
      return 0;
    case kRegGatePeriod:
      regs_.gate_period = data & 0xFFFF;
      return 0;
    case kRegGateLength:
      regs_.gate_length = data & 0xFFFF;
      return 0;
    case kRegTimingCtrl:
      regs_.timing_ctrl = data & (kTimingRun | kTimingHold);
      return 0;
    case kRegTimingGain:
      regs_.timing_gain = data & 0xFFFF;
      return 0;
    case kRegPhaseStep:
      regs_.phase_step = data & 0xF;
      return 0;
    case kRegTimingBias:
      regs_.timing_bias = sign_extend(data, kTimingBiasWidth);
      return 0;
    case kRegPhaseCode:
      if (dp || (ctl_.run_t && !(regs_.timing_ctrl & kTimingHold))) return 1;
      loop_writes_.phase_write = true;
      loop_writes_.phase_data = data & 0x7F;
      return 0;
    case kRegTimingStatus:
      if (dp) return 1;
      loop_writes_.rail_clear = data & (kRailLow | kRailHigh);
      return 0;
    case kRegMonCtrl:
      regs_.mon_en = data & 1;
      return 0;
    case kRegMonWindow:
      if ((data & 0xFFFFF) == 0) return 1;
      regs_.mon_window = data & 0xFFFFF;
      return 0;
    case kRegPrbsCtrl:
      regs_.prbs_en = data & 1;
      return 0;
    case kRegSeqCtrl:
      regs_.seq_ctrl = data & (kSeqEnable | kSeqAuto);
      return 0;
    default:
      break;
  }
  if (in_block(addr, kRegLevelInit0, kLevels)) {
    regs_.level_init[(addr - kRegLevelInit0) / 4] = sign_extend(data, 10);
    return 0;
  }
  if (in_block(addr, kRegSeqLen0, dfe_ ? 4 : 3)) {
    regs_.seq_len[(addr - kRegSeqLen0) / 4] = data & 0xFFFFFF;
    return 0;
  }
  return -1;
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
    // In the reset and the first cycle after it
    const bool cold = dp || dp_first_;
    const LqCoefSet zero;
    const LqCoefSet shadow = cold ? lq_cold_set(regs_.main_pos, regs_.thresh_init) : shadow_;
    const LqCoefSet& active = cold ? zero : visible_active_;

    if (in_block(addr, kRegShadowC0, kTaps))
      value = field(shadow.coef[(addr - kRegShadowC0) / 4], 9);
    else if (addr == kRegShadowH1)
      value = field(shadow.h1, kH1W);
    else if (in_block(addr, kRegShadowT0, kThr))
      value = field(shadow.thr[(addr - kRegShadowT0) / 4], 10);
    else if (in_block(addr, kRegActiveC0, kTaps)) {
      int i = (addr - kRegActiveC0) / 4;
      value = field(active.gated[i] ? 0 : active.coef[i], 9);
    } else if (addr == kRegActiveH1)
      value = field(active.h1, kH1W);
    else if (in_block(addr, kRegActiveT0, kThr))
      value = field(active.thr[(addr - kRegActiveT0) / 4], 10);
    else if (addr == kRegActiveGated || addr == kRegShadowGated) {
      const LqCoefSet& set = addr == kRegActiveGated ? active : shadow;
      for (int i = 0; i < kTaps; ++i)
        if (set.gated[i]) value |= 1u << i;
    } else
      value = cold ? 0 : visible_count_;
    if (!cold && loop_unknown_) out.prdata_mask = 0;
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
              ((visible_count_ & 3) << kStatusTagLsb) | (ctl_.run_a ? kStatusAdaptRun : 0) |
              (ctl_.run_t ? kStatusTimingRun : 0);
      if (trims_unknown_) out.prdata_mask &= ~kStatusLos;
      if (loop_unknown_) out.prdata_mask &= ~(kStatusPending | (3u << kStatusTagLsb));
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
    case kRegCalAmpl:
      value = dp ? 0 : cal_ampl_;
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
      if (read_loop_register(addr, value, out)) break;
      out.pslverr = true;
      out.prdata_mask = 0;
      break;
  }
  out.prdata = value;
}

// Returns false for an address outside these units
bool LqModel::read_loop_register(uint32_t addr, uint32_t& value, Out& out) {
  const bool dp = dp_active_;
  auto field = [](int v, int width) {
    return static_cast<uint32_t>(sign_extend(static_cast<uint32_t>(v), width));
  };
  bool loop_state = false;
  bool monitor_state = false;
  bool prbs_state = false;

  switch (addr) {
    case kRegAdaptCtrl:
      value = regs_.adapt_ctrl;
      break;
    case kRegStepAcq:
      value = regs_.step_acq;
      break;
    case kRegStepTrk:
      value = regs_.step_trk;
      break;
    case kRegCommitIntvl:
      value = regs_.commit_intvl;
      break;
    case kRegGatePeriod:
      value = regs_.gate_period;
      break;
    case kRegGateLength:
      value = regs_.gate_length;
      break;
    case kRegUpdateCount:
      value = dp ? 0 : adapt_.update_count();
      loop_state = true;
      break;
    case kRegAdaptStatus:
      value = dp ? 0 : (adapt_.acq_done() ? kAcqDone : 0) | (adapt_.release() ? kRelease : 0);
      loop_state = true;
      break;
    case kRegTimingCtrl:
      value = regs_.timing_ctrl;
      break;
    case kRegTimingGain:
      value = regs_.timing_gain;
      break;
    case kRegPhaseStep:
      value = static_cast<uint32_t>(regs_.phase_step);
      break;
    case kRegTimingBias:
      value = field(regs_.timing_bias, kTimingBiasWidth);
      break;
    case kRegPhaseCode:
      value = dp ? kPhaseMid : static_cast<uint32_t>(timing_.phase_code());
      loop_state = true;
      break;
    case kRegTimingStatus:
      value = dp ? 0 : timing_.rails();
      loop_state = true;
      break;
    case kRegTimingInteg:
      value = dp ? 0 : static_cast<uint32_t>(timing_.integral());
      loop_state = true;
      break;
    case kRegMonCtrl:
      value = regs_.mon_en ? 1 : 0;
      break;
    case kRegMonWindow:
      value = regs_.mon_window;
      break;
    case kRegMonCount:
      value = dp ? 0 : mon_count_;
      monitor_state = true;
      break;
    case kRegPrbsCtrl:
      value = regs_.prbs_en ? 1 : 0;
      break;
    case kRegPrbsStatus:
      value = dp ? 0 : (prbs_.lock ? 1 : 0);
      prbs_state = true;
      break;
    case kRegPrbsErrLo:
      value = dp ? 0 : static_cast<uint32_t>(prbs_.count);
      prbs_hi_copy_ = dp ? 0 : prbs_.count >> 32;
      prbs_state = true;
      break;
    case kRegPrbsErrHi:
      value = dp ? 0 : static_cast<uint32_t>(prbs_hi_copy_);
      prbs_state = true;
      break;
    case kRegSeqCtrl:
      value = regs_.seq_ctrl;
      break;
    case kRegSeqState:
      value = dp ? 0
                 : static_cast<uint32_t>(seq_.step()) | (seq_.done() << kSeqDoneLsb) |
                       (seq_.frozen() ? kSeqFrozen : 0);
      loop_state = true;
      break;
    default:
      if (in_block(addr, kRegLevelInit0, kLevels)) {
        value = field(regs_.level_init[(addr - kRegLevelInit0) / 4], 10);
      } else if (in_block(addr, kRegLevel0, kLevels)) {
        value = dp ? 0 : field(adapt_.level((addr - kRegLevel0) / 4), 10);
        loop_state = true;
      } else if (in_block(addr, kRegSeqLen0, dfe_ ? 4 : 3)) {
        value = regs_.seq_len[(addr - kRegSeqLen0) / 4];
      } else if (in_block(addr, kRegErrPow0Lo, 2 * kLevels)) {
        const int s = static_cast<int>((addr - kRegErrPow0Lo) / 8);
        const uint64_t power = mon_copy_.power[s];
        value = dp ? 0 : ((addr - kRegErrPow0Lo) % 8 ? static_cast<uint32_t>(power >> 32) & 0xFFFF
                                                    : static_cast<uint32_t>(power));
        monitor_state = true;
      } else if (in_block(addr, kRegErrCnt0, kLevels)) {
        value = dp ? 0 : mon_copy_.count[(addr - kRegErrCnt0) / 4];
        monitor_state = true;
      } else if (in_block(addr, kRegHist0, kHistBins)) {
        value = dp ? 0 : mon_copy_.hist[(addr - kRegHist0) / 4];
        monitor_state = true;
      } else {
        return false;
      }
      break;
  }

  if (!dp && ((loop_state && loop_unknown_) || (monitor_state && mon_unknown_) ||
              (prbs_state && !prbs_exact())))
    out.prdata_mask = 0;
  return true;
}
