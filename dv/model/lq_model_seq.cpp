// ============================================================================
// lq_model_seq.cpp : bring-up sequencer model
// ============================================================================
#include "lq_model.h"

using namespace lq;

// ============================================================================
// Controls
// ============================================================================
LqControls LqSequencer::controls(bool seq_enable, int step, uint32_t count,
                                 uint32_t ffe_length, uint32_t adapt_ctrl, uint32_t timing_ctrl,
                                 bool los, bool dfe) {
  LqControls ctl;
  if (seq_enable) {
    const bool running = step >= kSeqTiming;
    ctl.run_a = running;
    ctl.run_t = running;
    ctl.track = step == kSeqTrack;
    ctl.en_level = running && (adapt_ctrl & kAdaptLevel);
    ctl.en_ffe = step >= kSeqFfe && (adapt_ctrl & kAdaptFfe);
    ctl.en_h1 = dfe && step >= kSeqFfe && (adapt_ctrl & kAdaptH1);
    ctl.bias_en = step > kSeqFfe || (step == kSeqFfe && count >= (ffe_length >> bias_start_log(dfe)));
  } else {
    ctl.run_a = adapt_ctrl & kAdaptRun;
    ctl.run_t = timing_ctrl & kTimingRun;
    ctl.track = adapt_ctrl & kAdaptTrack;
    ctl.en_level = adapt_ctrl & kAdaptLevel;
    ctl.en_ffe = adapt_ctrl & kAdaptFfe;
    ctl.en_h1 = dfe && (adapt_ctrl & kAdaptH1);
    ctl.bias_en = true;
  }
  ctl.halt_a = !ctl.run_a || (adapt_ctrl & kAdaptFreeze) || los;
  ctl.halt_t = !ctl.run_t || (timing_ctrl & kTimingHold) || los;
  return ctl;
}

// ============================================================================
// Steps
// ============================================================================
int LqSequencer::next_step(int step) const {
  if (step == kSeqFfe) return dfe_ ? kSeqDfe : kSeqTrack;
  return step + 1;
}

void LqSequencer::enter(int step) {
  step_ = step;
  count_ = 0;
  cal_started_ = false;
}

void LqSequencer::outputs(const In& in, Out& out) const {
  out = Out();
  if (!in.rst_n) return;
  out.step = step_;
  out.done = done_;
  out.frozen = frozen_;
  out.cal_start = in.enable && step_ == kSeqOffset && !frozen_ && !in.los && !cal_started_ &&
                  !in.cal_busy;
}

bool LqSequencer::clock(const In& in) {
  if (!in.rst_n) {
    enter(kSeqIdle);
    done_ = 0;
    frozen_ = false;
    in_reset_ = true;
    return false;
  }
  const bool first = in_reset_;
  in_reset_ = false;

  Out out;
  outputs(in, out);
  bool track_entered = false;

  if (!in.enable_next) {
    enter(kSeqIdle);
    frozen_ = false;
  } else if (in.start || (first && in.enable && in.auto_start)) {
    enter(kSeqOffset);
    done_ = 0;
    frozen_ = in.los;
  } else if (step_ != kSeqIdle && frozen_) {
    if (!in.los) {
      enter((done_ & 1) ? kSeqTiming : kSeqOffset);
      frozen_ = false;
    }
  } else if (step_ != kSeqIdle && in.los) {
    frozen_ = true;
  } else if (step_ != kSeqIdle && step_ != kSeqTrack) {
    if (in.valid_i1) ++count_;
    const bool counted = count_ >= in.length[step_ - kSeqOffset];
    bool ends = counted;
    if (step_ == kSeqOffset) {
      ends = cal_started_ && !in.cal_busy && counted;
      if (out.cal_start) cal_started_ = true;
    }
    if (ends) {
      done_ |= 1u << (step_ - kSeqOffset);
      enter(next_step(step_));
      track_entered = step_ == kSeqTrack;
    }
  }
  return track_entered;
}
