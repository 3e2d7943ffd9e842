// ============================================================================
// lq_sd_model.cpp : cycle behaviour of the lq_sd model
// ============================================================================
#include <stdexcept>

#include "lq_sd_model.h"

namespace sd {

namespace {

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

int sign_of(int value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

int32_t saturate_acc(int64_t value) {
  if (value < kAccMin) return kAccMin;
  if (value > kAccMax) return kAccMax;
  return static_cast<int32_t>(value);
}

}  // namespace

// ----------------------------------------------------------------------------
// Construction and resets
// ----------------------------------------------------------------------------
SdModel::SdModel(int lanes, int block, int adapt_lanes)
    : lanes_(lanes), block_(block), adapt_lanes_(adapt_lanes), latency_(6 + log2_of(block / 2)),
      detector_(lanes, block) {
  if (adapt_lanes < 1 || adapt_lanes > 16 || lanes % adapt_lanes != 0)
    throw std::invalid_argument("ADAPT_LANES must divide LANES and lie from 1 to 16");
  reset_all();
}

void SdModel::reset_all() {
  sync_ = {false, false};
  dp_ctrl_ = false;
  dp_delay_ = {false, false};

  precode_ = false;
  adapt_ = kAdaptReset;
  commit_intvl_ = kCommitIntvlReset;
  ref_unit_ = kUnitReset;
  err_window_ = kErrWindowReset;
  prbs_en_ = false;

  reset_datapath(kUnitReset);
}

void SdModel::reset_datapath(uint32_t unit) {
  const RefSet grid = grid_set(static_cast<int>(unit));
  active_ = grid;
  for (int i = 0; i < kRefs; ++i) acc_[i] = static_cast<int32_t>(grid.ref[i]) * (1 << kAccFrac);
  tag_ = 0;
  pending_soft_ = false;
  pending_adapt_ = false;
  request_adapt_ = false;
  commit_count_ = 0;
  update_count_ = 0;
  rotation_ = 0;
  track_count_ = 0;
  interval_count_ = 0;
  drain_ = 0;

  carry_ = cleared_carry(half());
  word_count_ = 0;
  previous_samples_.assign(lanes_, 0);
  previous_level_ = 0;
  flight_.clear();
  adding_.clear();

  dec_valid_ = false;
  dec_sym_.assign(lanes_, 0);
  last_levels_.assign(lanes_, 0);
  output_level_ = 0;

  errpow_sum_ = 0;
  errpow_words_ = 0;
  errpow_snapshot_ = 0;
  err_windows_ = 0;
  snapshots_.clear();
  err_power_hi_copy_ = 0;

  prbs_history_ = 0;
  prbs_words_.clear();
  prbs_lock_ = false;
  prbs_run_ = 0;
  prbs_errors_ = 0;
  prbs_err_hi_copy_ = 0;
}

// ----------------------------------------------------------------------------
// Views
// ----------------------------------------------------------------------------
RefSet SdModel::shadow_set() const {
  RefSet set;
  for (int i = 0; i < kRefs; ++i) set.ref[i] = static_cast<int8_t>(acc_[i] >> kAccFrac);
  return set;
}

bool SdModel::busy() const {
  if (dp_reset()) return false;
  return (adapt_ & kAdaptRun) != 0 || drain_ > 0;
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
void SdModel::eval(const SdPins& pins, SdPorts& out) {
  if (!pins.rst_n) reset_all();

  out.dec_valid = dec_valid_;
  out.dec_sym = dec_sym_;
  out.pready = pins.rst_n && sync_[1];
  out.prdata = 0;
  out.pslverr = false;

  if (out.pready && pins.psel && pins.penable) {
    const Access access = decide_access(pins);
    out.prdata = access.error ? 0 : access.read;
    out.pslverr = access.error;
  }
}

void SdModel::clock(const SdPins& pins) {
  const uint64_t now = cycle_++;
  if (!pins.rst_n) {
    reset_all();
    return;
  }

  // Values held in this cycle
  const bool reset_now = dp_reset();
  const RefSet shadow = shadow_set();
  const bool dp_ctrl_now = dp_ctrl_;
  const uint32_t unit_now = ref_unit_;
  const bool precode_now = precode_;
  const uint32_t intvl_now = commit_intvl_;
  const uint32_t window_now = err_window_;
  const bool prbs_en_now = prbs_en_;
  const uint32_t adapt_now = adapt_;

  // APB access, decided on the state of this cycle
  bool soft_commit = false;
  bool prbs_clear = false;
  if (sync_[1] && pins.psel && pins.penable) apply_access(pins, soft_commit, prbs_clear);

  if (!reset_now) {
    // Error power snapshot one cycle after the window's last word
    while (!snapshots_.empty() && snapshots_.front().due == now) {
      errpow_snapshot_ = snapshots_.front().value;
      err_windows_ = (err_windows_ + 1) & 0xFFFF;
      snapshots_.pop_front();
    }

    // PRBS checker, results of the word on the port three cycles ago
    if (prbs_clear) prbs_errors_ = 0;
    // LOCK is 0 in a cycle with EN at 0, so a word landing in it is neither
    // counted nor counted toward lock, although EN was 1 on the port
    while (!prbs_words_.empty() && prbs_words_.front().due == now) {
      if (prbs_en_now) apply_prbs(prbs_words_.front());
      prbs_words_.pop_front();
    }
    if (!prbs_en_now) {
      prbs_lock_ = false;
      prbs_run_ = 0;
    }
    if (dec_valid_) {
      PrbsWord word;
      word.due = now + kPrbsDelay - 1;
      word.counted = prbs_en_now;
      word.errors = prbs_word_errors(dec_sym_);
      prbs_words_.push_back(word);
    }

    // Accumulators and error power, words accepted L + 2 cycles ago
    bool request = false;
    while (!adding_.empty() && adding_.front().accept + latency_ + 2 == now) {
      request |= add_word(adding_.front(), intvl_now, window_now);
      adding_.pop_front();
    }

    // Output register
    dec_valid_ = false;
    if (!flight_.empty() && flight_.front().accept + latency_ == now + 1) {
      output_word(flight_.front(), precode_now);
      adding_.push_back(std::move(flight_.front()));
      flight_.pop_front();
    }

    // Commits
    const bool hold = pins.hold;
    const bool apply = pins.in_valid && (pending_soft_ || (pending_adapt_ && !hold));
    if (hold) pending_adapt_ = false;
    if (apply) {
      ++commit_count_;
      tag_ = (tag_ + 1) & 3;
      pending_soft_ = false;
      pending_adapt_ = false;
    }
    if (request_adapt_ && !hold) pending_adapt_ = true;
    request_adapt_ = request;
    if (soft_commit) pending_soft_ = true;

    // The word of this cycle takes the committed set with it
    if (pins.in_valid) {
      if (apply) active_ = shadow;
      accept_word(pins, adapt_now);
    }

    drain_ = (adapt_now & kAdaptRun) ? kDrain : (drain_ > 0 ? drain_ - 1 : 0);
  }

  // Synchronizer and soft reset release delay
  dp_delay_[1] = dp_delay_[0];
  dp_delay_[0] = dp_ctrl_now;
  sync_[1] = sync_[0];
  sync_[0] = true;

  // Every reset cycle loads the grid of the unit held in it, and so does the
  // cycle before the first, because the datapath reads as reset from then on
  if (reset_now || dp_reset()) reset_datapath(unit_now);
}

// ----------------------------------------------------------------------------
// Words
// ----------------------------------------------------------------------------
void SdModel::accept_word(const SdPins& pins, uint32_t adapt) {
  const int h = half();
  if (static_cast<int>(pins.in_data.size()) != lanes_) throw std::invalid_argument("in_data must hold LANES samples");

  // Update word, tracking count and rotation
  const bool run = (adapt & kAdaptRun) != 0;
  const bool track = (adapt & kAdaptTrack) != 0;
  bool update = false;
  if (run && !pins.hold) {
    update = !track || track_count_ == kTrackDiv - 1;
    if (track) track_count_ = (track_count_ + 1) % kTrackDiv;
  }

  Flight word;
  word.accept = cycle_ - 1;
  word.update = update;
  word.step = static_cast<int>(track ? (adapt >> kStepTrkLsb) & 0xF : (adapt >> kStepAcqLsb) & 0xF);
  word.levels.resize(lanes_);
  if (trace_)
    detector_.decide(pins.in_data.data(), active_, carry_, word.levels.data(), &traced_halves_, &traced_folds_);
  else
    detector_.decide(pins.in_data.data(), active_, carry_, word.levels.data());

  // Errors on the adaptation lanes
  for (int j = 0; j < adapt_lanes_; ++j) {
    const int lane = rotation_ + j * stride();
    int sample = 0;
    if (lane >= h)
      sample = pins.in_data[lane - h];
    else if (word_count_ > 0)
      sample = previous_samples_[lanes_ - h + lane];
    const int level = word.levels[lane];
    const int before = lane > 0 ? word.levels[lane - 1] : previous_level_;
    const int entry = kStates * before + level;
    const int error = sample - active_.ref[entry];
    word.gradient[entry] += sign_of(error);
    word.square_sum += static_cast<uint64_t>(error * error);
  }

  if (update) rotation_ = (rotation_ + 1) % stride();
  previous_level_ = word.levels[lanes_ - 1];
  previous_samples_.assign(pins.in_data.begin(), pins.in_data.end());
  ++word_count_;
  flight_.push_back(std::move(word));
}

void SdModel::output_word(const Flight& word, bool precode) {
  int before = output_level_;
  for (int n = 0; n < lanes_; ++n) {
    const int level = word.levels[n];
    const int out = precode ? (level + before) & 3 : level;
    dec_sym_[n] = gray_symbol(out);
    before = level;
  }
  output_level_ = before;
  last_levels_ = word.levels;
  dec_valid_ = true;
}

bool SdModel::add_word(const Flight& word, uint32_t intvl, uint32_t window) {
  bool request = false;
  if (word.update) {
    for (int i = 0; i < kRefs; ++i)
      acc_[i] = saturate_acc(static_cast<int64_t>(acc_[i]) + static_cast<int64_t>(word.gradient[i]) * (1 << word.step));
    ++update_count_;
    if (intvl != 0) {
      if (static_cast<uint32_t>(interval_count_) + 1 >= intvl) {
        interval_count_ = 0;
        request = true;
      } else {
        ++interval_count_;
      }
    }
  }

  errpow_sum_ += word.square_sum;
  ++errpow_words_;
  if (errpow_words_ >= (1u << window)) {
    Snapshot snapshot;
    snapshot.due = cycle_;
    snapshot.value = errpow_sum_ & ((uint64_t{1} << 48) - 1);
    snapshots_.push_back(snapshot);
    errpow_sum_ = 0;
    errpow_words_ = 0;
  }
  return request;
}

// ----------------------------------------------------------------------------
// PRBS31 checker
// ----------------------------------------------------------------------------
uint32_t SdModel::prbs_word_errors(const std::vector<uint8_t>& symbols) {
  uint32_t errors = 0;
  uint64_t history = prbs_history_;
  for (int n = 0; n < lanes_; ++n) {
    for (int bit = 1; bit >= 0; --bit) {
      const uint64_t b = (symbols[n] >> bit) & 1;
      const uint64_t check = b ^ ((history >> 27) & 1) ^ ((history >> 30) & 1);
      errors += static_cast<uint32_t>(check);
      history = ((history << 1) | b) & 0x7FFFFFFFull;
    }
  }
  prbs_history_ = history;
  return errors;
}

void SdModel::apply_prbs(const PrbsWord& word) {
  if (!word.counted) return;
  if (prbs_lock_) {
    const uint64_t sum = prbs_errors_ + word.errors;
    prbs_errors_ = sum < prbs_errors_ ? ~uint64_t{0} : sum;
  }
  if (word.errors == 0) {
    if (prbs_run_ < kPrbsLockRun) ++prbs_run_;
    if (prbs_run_ >= kPrbsLockRun) prbs_lock_ = true;
  } else {
    prbs_run_ = 0;
    if (word.errors >= static_cast<uint32_t>(lanes_ / 2)) prbs_lock_ = false;
  }
}

}  // namespace sd
